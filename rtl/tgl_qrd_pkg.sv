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

  // ARRAY INPUT MASKS
  // Every unit and the boundary are wired only to the words their schedule can select, and the
  // rest of their input pins are tied to zero, to keep the broadcast nets short. The masks follow
  // the table lookups of tgl_qrd_unit and tgl_qrd_boundary. Lookups are made at phases 0 to
  // PERIOD - 1 only, and the stage and column tags are zero out of reset.
  typedef logic [NUM_COLS-1:0] col_mask_t[NUM_UNITS];
  typedef logic [NUM_UNITS-1:0] unit_mask_t[NUM_UNITS];
  typedef logic [TOKEN_DEPTH-1:0] token_mask_t[NUM_UNITS];
  typedef logic [NUM_STAGES-1:0] stage_mask_t[NUM_UNITS];
  typedef logic [NUM_STAGES*CORDIC_ITER-1:0] dir_mask_t[NUM_UNITS];  // stage s at bit 16 s

  function automatic col_mask_t unit_row_cols();
    col_mask_t cols;
    logic [NUM_COLS-1:0] mask;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      mask = '0;
      for (int residue = 0; residue < PERIOD; residue++) begin
        if (SLOT[unit][residue].stage == '0) mask[SLOT[unit][residue].col] = 1'b1;
      end
      cols[unit] = mask;
    end
    return cols;
  endfunction

  function automatic unit_mask_t unit_sources();
    unit_mask_t sources;
    logic [NUM_UNITS-1:0] mask;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      mask = '0;
      for (int residue = 0; residue < PERIOD; residue++) mask[UNIT_SOURCE[unit][residue]] = 1'b1;
      sources[unit] = mask;
    end
    return sources;
  endfunction

  function automatic token_mask_t unit_tokens();
    token_mask_t positions;
    logic [TOKEN_DEPTH-1:0] mask;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      mask = '0;
      for (int residue = 0; residue < PERIOD; residue++) begin
        mask[(UNIT_TAP[unit][residue]>0)?UNIT_TAP[unit][residue]-1 : 0] = 1'b1;
      end
      positions[unit] = mask;
    end
    return positions;
  endfunction

  // stages of the slots, and with tags also stage 0 out of reset
  function automatic stage_mask_t unit_stages(input logic tags);
    stage_mask_t stages;
    logic [NUM_STAGES-1:0] mask;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      mask = NUM_STAGES'(tags);
      for (int residue = 0; residue < PERIOD; residue++) mask[SLOT[unit][residue].stage] = 1'b1;
      stages[unit] = mask;
    end
    return stages;
  endfunction

  // Only the displacement cells read the parameters.
  function automatic stage_mask_t unit_param_stages();
    stage_mask_t stages;
    logic [NUM_STAGES-1:0] mask;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      mask = '0;
      for (int residue = 0; residue < PERIOD; residue++) begin
        if (int'(SLOT[unit][residue].col) == DISP_COL) mask[SLOT[unit][residue].stage] = 1'b1;
      end
      stages[unit] = mask;
    end
    return stages;
  endfunction

  // A unit without cells one cycle behind their boundary never uses the directions of this cycle.
  function automatic logic [NUM_UNITS-1:0] unit_lag1();
    logic [NUM_UNITS-1:0] lag1;
    lag1 = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int residue = 0; residue < PERIOD; residue++) begin
        if (SLOT[unit][residue].valid &&
            UNIT_TAP[unit][residue] == STAGE_START[SLOT[unit][residue].stage] + 1)
          lag1[unit] = 1'b1;
      end
    end
    return lag1;
  endfunction

  // direction bits that pipeline positions first to last take
  function automatic logic [CORDIC_ITER-1:0] position_bits(input int first, input int last);
    logic [CORDIC_ITER-1:0] bits;
    bits = '0;
    for (int position = first; position <= last; position++) begin
      for (int bit_index = 0; bit_index < CORDIC_ITER; bit_index++) begin
        if (position_dirs(CORDIC_ITER'(1) << bit_index, position) != '0) bits[bit_index] = 1'b1;
      end
    end
    return bits;
  endfunction

  // Position 0 looks up the stage of the slot ahead, every later position the tag before it.
  function automatic dir_mask_t unit_dir_bits(input logic second);
    stage_mask_t slot_stages;
    stage_mask_t tag_stages;
    logic [NUM_STAGES-1:0] slot_mask;
    logic [NUM_STAGES-1:0] tag_mask;
    logic [CORDIC_ITER-1:0] mask;
    logic [NUM_STAGES*CORDIC_ITER-1:0] stage_bits;
    dir_mask_t bits;
    slot_stages = unit_stages(1'b0);
    tag_stages  = unit_stages(1'b1);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      slot_mask = slot_stages[unit];
      tag_mask  = tag_stages[unit];
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        mask = '0;
        if (second) begin
          if (tag_mask[stage]) mask = position_bits(COMP_POSITION + 1, CELL_LATENCY - 1);
        end else begin
          if (slot_mask[stage]) mask = position_bits(0, 0);
          if (tag_mask[stage]) mask |= position_bits(1, COMP_POSITION);
        end
        stage_bits[CORDIC_ITER*stage+:CORDIC_ITER] = mask;
      end
      bits[unit] = stage_bits;
    end
    return bits;
  endfunction

  // An idle residue (-1) registers as the last stage.
  function automatic logic [NUM_STAGES-1:0] boundary_stages();
    logic [STAGE_W-1:0] stage;
    logic [NUM_STAGES-1:0] stages;
    stages = NUM_STAGES'(1);
    for (int residue = 0; residue < PERIOD; residue++) begin
      stage = STAGE_W'(BOUNDARY_STAGE[residue]);
      stages[stage] = 1'b1;
    end
    return stages;
  endfunction

  function automatic logic [NUM_UNITS-1:0] boundary_sources();
    logic [NUM_UNITS-1:0] sources;
    sources = '0;
    for (int residue = 0; residue < PERIOD; residue++) begin
      sources[(BOUNDARY_STAGE[residue]>0)?BOUNDARY_SOURCE[BOUNDARY_STAGE[residue]] : 0] = 1'b1;
    end
    return sources;
  endfunction

  function automatic logic [TOKEN_DEPTH-1:0] boundary_tokens();
    logic [ NUM_STAGES-1:0] stages;
    logic [TOKEN_DEPTH-1:0] positions;
    stages = boundary_stages();
    positions = '0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (stages[stage]) positions[STAGE_START[stage]] = 1'b1;
    end
    return positions;
  endfunction

  localparam col_mask_t UNIT_ROW_COLS = unit_row_cols();
  localparam unit_mask_t UNIT_SOURCES = unit_sources();
  localparam token_mask_t UNIT_TOKENS = unit_tokens();
  localparam stage_mask_t UNIT_NEGATE_STAGES = unit_stages(1'b0);
  localparam stage_mask_t UNIT_PARAM_STAGES = unit_param_stages();
  localparam logic [NUM_UNITS-1:0] UNIT_LAG1 = unit_lag1();
  localparam dir_mask_t UNIT_FIRST_BITS = unit_dir_bits(1'b0);
  localparam dir_mask_t UNIT_SECOND_BITS = unit_dir_bits(1'b1);
  localparam logic [NUM_UNITS-1:0] BOUNDARY_SOURCES = boundary_sources();
  localparam logic [TOKEN_DEPTH-1:0] BOUNDARY_TOKENS = boundary_tokens();
  localparam logic [NUM_STAGES-1:0] BOUNDARY_STAGES = boundary_stages();

endpackage
