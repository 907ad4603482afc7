// Path records, child enumeration and metric arithmetic of the tree search.
package tgl_kbest_pkg;
  import tgl_pkg::*;

  // WIDTHS
  localparam int SLOT_IDX_W = $clog2(MAX_K);
  localparam int CHILD_IDX_W = $clog2(MAX_K + 1);
  localparam int SEQ_W = 3;  // RE tag inside a stage, bit 0 selects the storage bank
  localparam int OFFSET_W = 9;  // f - z of a child, within +-255 lattice steps
  localparam int WIDE_W = 11;  // enumeration intermediates
  localparam int ERROR_W = OFFSET_W + CTR_FRAC;
  localparam int SQUARE_W = 2 * ERROR_W;
  localparam int NPROD_W = DATA_W + Z_W;
  localparam int NSHIFT = 3;
  localparam int FIRST_CHILDREN = 3;  // children enumerated in one step from the center

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [MAX_LEVELS-1:0][DATA_W-1:0] centers_t;
  typedef logic [MAX_LEVELS-1:0][Z_W-1:0] zvec_t;

  // A path as it enters a stage. The first child of c_own at this level comes with it.
  typedef struct packed {
    logic                start;         // slot 0 of an RE window
    logic                valid;
    metric_t             metric;
    zvec_t               z;
    logic [DATA_W-1:0]   c_own;         // center of this level
    logic [DATA_W-1:0]   c_next;        // center of the level below
    logic                first_valid;
    logic [Z_W-1:0]      first_z;
    logic [OFFSET_W-1:0] first_offset;
  } kb_path_t;

  // Bounds of one level as the enumeration sees them
  typedef struct packed {
    logic signed [Z_W-1:0] zmin;
    logic signed [Z_W-1:0] zmax;
  } kb_bounds_t;

  typedef struct packed {
    logic [FIRST_CHILDREN-1:0]               valid;
    logic [FIRST_CHILDREN-1:0][Z_W-1:0]      z;
    logic [FIRST_CHILDREN-1:0][OFFSET_W-1:0] offset;
  } kb_first_t;

  // A parent inside a stage, one register per cycle after arrival
  typedef struct packed {
    logic                  win;          // a slot of an RE window, valid or not
    logic [SLOT_IDX_W-1:0] slot;
    logic [SEQ_W-1:0]      seq;
    logic                  entry;
    logic [K_W-1:0]        k;
    logic                  active;
    logic                  active_next;
    logic                  valid;
    metric_t               metric;
    zvec_t                 z;
    logic [DATA_W-1:0]     c_own;
    logic [DATA_W-1:0]     c_next;
    logic [DATA_W-1:0]     c_after;
  } kb_step_t;

  // A scored child as the merge stores it
  typedef struct packed {
    metric_t             metric;
    logic [Z_W-1:0]      z;
    logic [DATA_W-1:0]   c_next;
    logic [DATA_W-1:0]   c_after;
    logic                first_valid;
    logic [Z_W-1:0]      first_z;
    logic [OFFSET_W-1:0] first_offset;
  } kb_child_t;

  // ENUMERATION
  // The first three children of a center follow from t = round(c) and the room left on either side
  // of it inside the bounds. Offsets are f - z with f = floor(c), so the error is {offset, c[7:0]}.
  function automatic kb_first_t first_children(input logic [DATA_W-1:0] center,
                                               input kb_bounds_t bounds);
    wide_t floor_value;
    wide_t target;
    wide_t zmin;
    wide_t zmax;
    wide_t room_up;
    wide_t room_down;
    wide_t toward;
    wide_t away;
    wide_t step;
    wide_t pick[FIRST_CHILDREN];
    logic ok[FIRST_CHILDREN];
    kb_first_t result;

    floor_value = wide_t'(signed'(center[DATA_W-1:CTR_FRAC]));
    target = floor_value + wide_t'(center[CTR_FRAC-1]);
    zmin = wide_t'(bounds.zmin);
    zmax = wide_t'(bounds.zmax);
    room_up = zmax - target;
    room_down = target - zmin;
    step = center[CTR_FRAC-1] ? -wide_t'(1) : wide_t'(1);
    toward = center[CTR_FRAC-1] ? room_down : room_up;
    away = center[CTR_FRAC-1] ? room_up : room_down;

    if (zmin > zmax) begin
      for (int j = 0; j < FIRST_CHILDREN; j++) begin
        ok[j]   = 1'b0;
        pick[j] = '0;
      end
    end else if (room_up < 0) begin
      for (int j = 0; j < FIRST_CHILDREN; j++) begin
        pick[j] = zmax - wide_t'(j);
        ok[j]   = pick[j] >= zmin;
      end
    end else if (room_down < 0) begin
      for (int j = 0; j < FIRST_CHILDREN; j++) begin
        pick[j] = zmin + wide_t'(j);
        ok[j]   = pick[j] <= zmax;
      end
    end else begin
      pick[0] = target;
      ok[0]   = 1'b1;
      if (toward >= 1) begin
        pick[1] = target + step;
        ok[1]   = 1'b1;
      end else begin
        pick[1] = target - step;
        ok[1]   = away >= 1;
      end
      if (toward >= 1 && away >= 1) begin
        pick[2] = target - step;
        ok[2]   = 1'b1;
      end else if (toward >= 2) begin
        pick[2] = target + 2 * step;
        ok[2]   = 1'b1;
      end else begin
        pick[2] = target - 2 * step;
        ok[2]   = toward == 0 && away >= 2;
      end
    end

    for (int j = 0; j < FIRST_CHILDREN; j++) begin
      result.valid[j] = ok[j];
      result.z[j] = ok[j] ? pick[j][Z_W-1:0] : '0;
      result.offset[j] = ok[j] ? OFFSET_W'(floor_value - pick[j]) : '0;
    end
    return result;
  endfunction

  // ARITHMETIC
  function automatic logic [DATA_W-1:0] sat_center(input logic signed [NPROD_W:0] value);
    if (value > (NPROD_W + 1)'(signed'(32'sd32767))) return 16'h7fff;
    if (value < (NPROD_W + 1)'(signed'(-32'sd32768))) return 16'h8000;
    return value[DATA_W-1:0];
  endfunction

  // c - rnd(nr * z, 3), where the product already holds the rounding constant
  function automatic logic [DATA_W-1:0] center_update(input logic [DATA_W-1:0] center,
                                                      input logic signed [NPROD_W-1:0] rounded);
    logic signed [NPROD_W:0] difference;
    difference = (NPROD_W + 1)'(signed'(center)) - (NPROD_W + 1)'(rounded >>> NSHIFT);
    return sat_center(difference);
  endfunction

endpackage
