// Children of a center in enumeration order, three cycles from center to lattice integers.
module tgl_kbest_enum
  import tgl_pkg::*;
  import tgl_kbest_pkg::*;
(
    input  logic                                  clk,
    input  logic       [DATA_W-1:0]               center,
    input  kb_bounds_t                            bounds,
    output logic       [ MAX_K-1:0]               valid,
    output logic       [ MAX_K-1:0][     Z_W-1:0] z,
    output logic       [ MAX_K-1:0][OFFSET_W-1:0] offset
);

  // SIDES OF THE ZIG-ZAG
  // The children alternate between the integers above and below the center while both sides
  // have room, then continue on the longer side.
  wide_t floor_value;
  wide_t zmin;
  wide_t zmax;
  wide_t width;
  wide_t room_up;
  wide_t room_down;

  assign floor_value = wide_t'(signed'(center[DATA_W-1:CTR_FRAC]));
  assign zmin = wide_t'(bounds.zmin);
  assign zmax = wide_t'(bounds.zmax);
  assign width = (zmax < zmin) ? '0 : zmax - zmin + wide_t'(1);
  assign room_up = zmax - floor_value;
  assign room_down = floor_value - zmin + wide_t'(1);

  wide_t a_up_count;
  wide_t a_down_count;
  wide_t a_up_first;
  wide_t a_down_first;
  wide_t a_up_offset;
  wide_t a_down_offset;
  logic  a_up_leads;

  always_ff @(posedge clk) begin
    a_up_count <= (room_up < 0) ? '0 : ((room_up > width) ? width : room_up);
    a_down_count <= (room_down < 0) ? '0 : ((room_down > width) ? width : room_down);
    a_up_first <= (floor_value + wide_t'(1) > zmin) ? floor_value + wide_t'(1) : zmin;
    a_down_first <= (floor_value < zmax) ? floor_value : zmax;
    a_up_offset <= (floor_value - zmin < -wide_t'(1)) ? floor_value - zmin : -wide_t'(1);
    a_down_offset <= (floor_value - zmax > 0) ? floor_value - zmax : '0;
    a_up_leads <= center[CTR_FRAC-1];
  end

  // PAIRED LENGTH
  wide_t paired;
  assign paired = (a_up_count < a_down_count) ? a_up_count : a_down_count;

  wide_t b_paired;
  wide_t b_total;
  logic  b_up_longer;
  logic  b_up_leads;
  wide_t b_up_first;
  wide_t b_down_first;
  wide_t b_up_offset;
  wide_t b_down_offset;
  wide_t b_up_tail;
  wide_t b_down_tail;
  wide_t b_up_tail_offset;
  wide_t b_down_tail_offset;

  always_ff @(posedge clk) begin
    b_paired <= paired;
    b_total <= a_up_count + a_down_count;
    b_up_longer <= a_up_count > a_down_count;
    b_up_leads <= a_up_leads;
    b_up_first <= a_up_first;
    b_down_first <= a_down_first;
    b_up_offset <= a_up_offset;
    b_down_offset <= a_down_offset;
    b_up_tail <= a_up_first - paired;
    b_down_tail <= a_down_first + paired;
    b_up_tail_offset <= a_up_offset + paired;
    b_down_tail_offset <= a_down_offset - paired;
  end

  // CHILD SELECTION
  for (genvar k = 0; k < MAX_K; k++) begin : g_child
    localparam wide_t Half = wide_t'(k / 2);
    localparam wide_t Index = wide_t'(k);
    logic  alternating;
    logic  up;
    wide_t pick;
    wide_t pick_offset;

    assign alternating = Half < b_paired;
    assign up = alternating ? (((k % 2) == 0) ? b_up_leads : !b_up_leads) : b_up_longer;

    always_comb begin
      if (alternating && up) begin
        pick = b_up_first + Half;
        pick_offset = b_up_offset - Half;
      end else if (alternating) begin
        pick = b_down_first - Half;
        pick_offset = b_down_offset + Half;
      end else if (up) begin
        pick = b_up_tail + Index;
        pick_offset = b_up_tail_offset - Index;
      end else begin
        pick = b_down_tail - Index;
        pick_offset = b_down_tail_offset + Index;
      end
    end

    logic unused;
    assign unused = ^{pick[WIDE_W-1:Z_W], pick_offset[WIDE_W-1:OFFSET_W]};

    always_ff @(posedge clk) begin
      valid[k] <= Index < b_total;
      z[k] <= pick[Z_W-1:0];
      offset[k] <= pick_offset[OFFSET_W-1:0];
    end
  end

endmodule
