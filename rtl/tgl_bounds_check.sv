// Handshake, beat order and bound value checks of the bounds unit, bound into every instance.
module tgl_bounds_check
  import tgl_pkg::*;
#(
    parameter int ROWS    = 2,
    parameter int BLOCK_W = 3,
    parameter int SUM_W   = 23
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    // INPUT BEATS
    input logic                    in_valid,
    input logic                    in_ready,
    input logic                    in_last,
    input prep_kind_e              in_kind,
    input logic       [       3:0] in_index,
    input mat_hdr_t                in_hdr,
    input logic       [PREP_W-1:0] in_data,

    // OUTPUT BEATS
    input logic                     out_valid,
    input logic                     out_ready,
    input logic                     out_last,
    input prep_kind_e               out_kind,
    input logic        [       3:0] out_index,
    input mat_hdr_t                 out_hdr,
    input lll_status_t              out_status,
    input logic        [PREP_W-1:0] out_data,

    // ROW SUMS BEFORE THE CLAMP
    input logic                      quad_valid,
    input logic        [BLOCK_W-1:0] quad_block,
    input logic signed [  SUM_W-1:0] sum_low   [ROWS],
    input logic signed [  SUM_W-1:0] sum_high  [ROWS]
);

  localparam int BOUNDS_BEAT = PREP_BEATS_LR - PREP_BEATS_QR - 1;  // right after T 7

  logic reset;
  logic was_reset;

  assign reset = !rst_n || dp_reset;

  always_ff @(posedge clk) was_reset <= reset;

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (reset) out_valid && !out_ready |=> out_valid &&
      $stable(
      out_kind
  ) && $stable(
      out_index
  ) && $stable(
      out_last
  ) && $stable(
      out_hdr
  ) && $stable(
      out_status
  ) && $stable(
      out_data
  ))
  else $error("bounds output changed while stalled");

  assert property (@(posedge clk) disable iff (reset) in_valid && !in_ready |=> in_valid && $stable(
      in_kind
  ) && $stable(
      in_index
  ) && $stable(
      in_last
  ) && $stable(
      in_data
  ))
  else $error("bounds input changed while stalled");

  // BEAT ORDER
  int in_beat;
  int out_beat;

  always_ff @(posedge clk) begin
    if (reset) begin
      in_beat  <= 0;
      out_beat <= 0;
    end else begin
      if (in_valid && in_ready) in_beat <= in_last ? 0 : in_beat + 1;
      if (out_valid && out_ready) out_beat <= out_last ? 0 : out_beat + 1;
    end
  end

  assert property (@(posedge clk) disable iff (reset)
      in_valid |-> in_last == (in_beat == PREP_BEATS_LLL - 1))
  else $error("bounds input beat %0d with last %0d", in_beat, in_last);

  assert property (@(posedge clk) disable iff (reset)
      out_valid |-> (out_kind == PREP_BOUNDS) == (out_beat == BOUNDS_BEAT) &&
      out_last == (out_beat == PREP_BEATS_LR - 1))
  else $error("bounds output beat %0d of kind %0d out of place", out_beat, out_kind);

  assert property (@(posedge clk) disable iff (reset)
      out_valid && out_beat == BOUNDS_BEAT - 1 |-> out_kind == PREP_T &&
      out_index == 4'(PREP_T_BEATS - 1))
  else $error("beat before BOUNDS is not T %0d", PREP_T_BEATS - 1);

  assert property (@(posedge clk) disable iff (reset || was_reset)
      out_valid && out_beat != 0 |-> out_hdr == $past(
      out_hdr
  ) && out_status == $past(
      out_status
  ))
  else $error("header or status changed within a context");

  mat_hdr_t context_hdr;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && in_beat == 0) context_hdr <= in_hdr;
  end

  assert property (@(posedge clk) disable iff (reset) out_valid |-> out_hdr == context_hdr)
  else $error("header not passed through");

  // BOUND VALUES
  // A plain model of the bounds from the T^-1 rows seen at the input.
  logic signed [T_W-1:0] tinv[MAX_LEVELS][MAX_LEVELS];

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && in_kind == PREP_TINV) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < MAX_LEVELS; col++) begin
          tinv[ROWS*int'(in_index[BLOCK_W-1:0])+row][col] <=
              in_data[MAX_LEVELS*T_W*row+T_W*col+:T_W];
        end
      end
    end
  end

  // Exact bounds of a level before the clamp
  function automatic void row_bounds(input int level, input mat_hdr_t hdr, output int low,
                                     output int high);
    int n;
    int wmin;
    int wmax;
    n = 2 * int'(hdr.layers);
    wmin = int'(omega_min(hdr.modulation));
    wmax = int'(omega_max(hdr.modulation));
    low = level < n ? 0 : wmin;
    high = level < n ? 0 : wmax;
    for (int col = 0; col < n && level < n; col++) begin
      low += int'(tinv[level][col]) * (tinv[level][col] > 0 ? wmin : wmax);
      high += int'(tinv[level][col]) * (tinv[level][col] > 0 ? wmax : wmin);
    end
  endfunction

  function automatic logic sums_match(input logic [BLOCK_W-1:0] block, input mat_hdr_t hdr,
                                      input logic signed [SUM_W-1:0] sum_low[ROWS],
                                      input logic signed [SUM_W-1:0] sum_high[ROWS]);
    int low;
    int high;
    for (int row = 0; row < ROWS; row++) begin
      int level;
      level = ROWS * int'(block) + row;
      if (level < 2 * int'(hdr.layers)) begin
        row_bounds(level, hdr, low, high);
        if (int'(sum_low[row]) != low || int'(sum_high[row]) != high) return 1'b0;
        if (low > 0 || high < 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic bounds_match(input logic [PREP_W-1:0] data, input mat_hdr_t hdr);
    int low;
    int high;
    logic signed [Z_W-1:0] zmin;
    logic signed [Z_W-1:0] zmax;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      row_bounds(level, hdr, low, high);
      low  = low < -Z_MAX ? -Z_MAX : low;
      high = high > Z_MAX ? Z_MAX : high;
      zmin = data[Z_W*level+:Z_W];
      zmax = data[MAX_LEVELS*Z_W+Z_W*level+:Z_W];
      if (int'(zmin) != low || int'(zmax) != high) return 1'b0;
      if (zmin < -Z_W'(Z_MAX) || zmax < -Z_W'(Z_MAX) || zmin > zmax) return 1'b0;
    end
    return data[PREP_W-1:2*MAX_LEVELS*Z_W] == '0;
  endfunction

  assert property (@(posedge clk) disable iff (reset) quad_valid |-> sums_match(
      quad_block, context_hdr, sum_low, sum_high
  ))
  else $error("row sums of T^-1 block %0d differ from the exact sums", quad_block);

  assert property (@(posedge clk) disable iff (reset)
      out_valid && out_kind == PREP_BOUNDS |-> bounds_match(
      out_data, out_hdr
  ))
  else $error("bounds differ from T^-1 or leave [-127, 127]");

  // COVERAGE
  logic clamp_low;  // some row sum of the block is clamped
  logic clamp_high;

  always_comb begin
    clamp_low  = 1'b0;
    clamp_high = 1'b0;
    for (int row = 0; row < ROWS; row++) begin
      if (sum_low[row] < -SUM_W'(Z_MAX)) clamp_low = 1'b1;
      if (sum_high[row] > SUM_W'(Z_MAX)) clamp_high = 1'b1;
    end
  end

  cover property (@(posedge clk) disable iff (reset) out_valid && !out_ready && out_kind == PREP_BOUNDS);
  cover property (@(posedge clk) in_valid && in_ready && in_kind == PREP_TINV ##1 in_valid && in_ready);
  cover property (@(posedge clk) disable iff (reset) quad_valid && clamp_low);
  cover property (@(posedge clk) disable iff (reset) quad_valid && clamp_high);

endmodule

bind tgl_bounds tgl_bounds_check #(
    .ROWS   (ROWS),
    .BLOCK_W(BLOCK_W),
    .SUM_W  (SUM_W)
) u_bounds_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .dp_reset  (ctl.dp_reset),
    .in_valid  (prep_in.valid),
    .in_ready  (prep_in.ready),
    .in_last   (prep_in.last),
    .in_kind   (prep_in.kind),
    .in_index  (prep_in.index),
    .in_hdr    (prep_in.hdr),
    .in_data   (prep_in.data),
    .out_valid (prep_out.valid),
    .out_ready (prep_out.ready),
    .out_last  (prep_out.last),
    .out_kind  (prep_out.kind),
    .out_index (prep_out.index),
    .out_hdr   (prep_out.hdr),
    .out_status(prep_out.status),
    .out_data  (prep_out.data),
    .quad_valid(quad_valid),
    .quad_block(quad_block),
    .sum_low   (sum_low),
    .sum_high  (sum_high)
);
