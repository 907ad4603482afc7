// Types, engine depths and schedule lookups of the QR array.
package tgl_qrd_pkg;

  import tgl_pkg::*;
  import tgl_qrd_sched_pkg::*;

  // ENGINE DEPTHS
  localparam int W = CORDIC_W;
  localparam int FIRST_STAGES = 9;  // negate and iteration 0, 7 double iterations, compensation
  localparam int SECOND_STAGES = 8;  // 7 double iterations, iteration 15 with compensation
  localparam int READ_STAGE = 7;  // first-engine stage whose cycle reads the state
  localparam int CELL_LATENCY = FIRST_STAGES + SECOND_STAGES;
  localparam int COMP_POSITION = FIRST_STAGES - 1;  // pipeline position of the first compensation
  localparam int X_DELAY = 2;  // registers from the unit select of a cell unit to its first engine
  localparam int BOUNDARY_X_DELAY = 1;  // registers from the unit select of the boundary to its engine
  localparam int TOKEN_DEPTH = STAGE_START[NUM_STAGES-1] + PERIOD + 1;
  localparam int ACCEPT_PHASE = PERIOD - 1;  // a row accepted here enters at phase 0

  // TYPES
  typedef logic signed [W-1:0] word_t;

  typedef struct packed {
    logic [W-1:0] im;
    logic [W-1:0] re;
  } cword_t;

  typedef struct packed {
    logic valid;
    logic first;   // row 0, the state starts from its initial value
    logic last;    // row 15, the state leaves for the output buffer
    logic update;  // row below the port count
  } token_t;

  typedef struct packed {
    logic               busy;   // slot holds a cell
    logic               lag1;   // starts one cycle after its boundary
    token_t             token;
    logic [STAGE_W-1:0] stage;
    logic [COL_W-1:0]   col;
  } op_tag_t;

  typedef struct packed {
    logic [LAYER_W-1:0] layers;
    logic [DATA_W-1:0]  sigma;
  } params_t;

  // phase count steps after a phase
  function automatic logic [PHASE_W-1:0] phase_after(input logic [PHASE_W-1:0] value,
                                                     input int count);
    int next;
    next = int'(value) + count;
    return PHASE_W'((next >= PERIOD) ? next - PERIOD : next);
  endfunction

  // directions of one pipeline position, the first engine up to COMP_POSITION
  function automatic logic [1:0] position_dirs(input logic [CORDIC_ITER-1:0] dirs,
                                               input int position);
    if (position == 0) return {1'b0, dirs[0]};
    if (position < COMP_POSITION) return dirs[2*position-1+:2];
    if (position == COMP_POSITION || position == CELL_LATENCY - 1)
      return {1'b0, dirs[CORDIC_ITER-1]};
    return dirs[2*(position-FIRST_STAGES)+1+:2];
  endfunction

endpackage
