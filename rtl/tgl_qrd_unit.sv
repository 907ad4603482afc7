// Cell unit of the QR array, one complex and two real rotations per cycle on a shared schedule.
module tgl_qrd_unit
  import tgl_pkg::*;
  import tgl_qrd_sched_pkg::*;
  import tgl_qrd_pkg::*;
#(
    parameter int UNIT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [PHASE_W-1:0] phase,  // residue of cells starting now
    input logic [PHASE_W-1:0] phase_read,  // residue of the state read now
    input logic [PHASE_W-1:0] phase_write,  // residue of the state written now
    input token_t [TOKEN_DEPTH-1:0] token_pipe,
    input cword_t row_x[NUM_COLS],
    input cword_t unit_x[NUM_UNITS],
    input logic [NUM_STAGES-1:0] negate,
    input logic [CORDIC_ITER-1:0] dir_first[NUM_STAGES],
    input logic [CORDIC_ITER-1:0] dir_second[NUM_STAGES],
    input logic live_negate,  // boundary directions of this cycle, unregistered
    input logic [CORDIC_ITER-1:0] live_first,
    input logic [CORDIC_ITER-1:0] live_second,
    input params_t params[NUM_STAGES],
    output cword_t x_out,
    output logic out_valid,
    output logic [STAGE_W-1:0] out_stage,
    output logic [COL_W-1:0] out_col,
    output cword_t out_value
);

  localparam int UNIT_W = $clog2(NUM_UNITS);

  typedef int residue_map_t[PHASE_SLOTS];

  typedef struct packed {
    logic              from_row;  // stage-0 cell, x from the row registers
    logic [COL_W-1:0]  col;
    logic [UNIT_W-1:0] source;
  } fetch_t;

  // token position one cycle before each slot starts
  function automatic residue_map_t token_positions();
    residue_map_t positions;
    for (int residue = 0; residue < PHASE_SLOTS; residue++) begin
      positions[residue] = (UNIT_TAP[UNIT][residue] > 0) ? UNIT_TAP[UNIT][residue] - 1 : 0;
    end
    return positions;
  endfunction

  function automatic logic [PHASE_SLOTS-1:0] lag1_slots();
    logic [PHASE_SLOTS-1:0] slots;
    for (int residue = 0; residue < PHASE_SLOTS; residue++) begin
      slots[residue] = SLOT[UNIT][residue].valid &&
          UNIT_TAP[UNIT][residue] == STAGE_START[SLOT[UNIT][residue].stage] + 1;
    end
    return slots;
  endfunction

  localparam residue_map_t TOKEN_POSITION = token_positions();
  localparam logic [PHASE_SLOTS-1:0] LAG1_SLOT = lag1_slots();

  // RESET STAGE
  // rst_n is registered inside the unit, so no reset path crosses the array in one cycle. Every
  // unit, the boundary and the array logic take it through one register, so their phases agree.
  logic stage_rst_n;

  always_ff @(posedge clk) stage_rst_n <= rst_n;

  // sigma (1 + j) in the displacement column of a used layer, zero elsewhere
  function automatic cword_t initial_state(input logic [STAGE_W-1:0] stage,
                                           input logic [COL_W-1:0] col);
    cword_t value;
    value = '0;
    if (int'(col) == DISP_COL && int'(stage) < int'(params[stage].layers)) begin
      value.re = W'(params[stage].sigma);
      value.im = W'(params[stage].sigma);
    end
    return value;
  endfunction

  // NEXT SLOT
  // Slot lookups are made one cycle ahead and registered, to keep the tables out of the datapath.
  logic [PHASE_W-1:0] phase_ahead;
  slot_t slot_ahead;
  slot_t slot;
  logic slot_lag1;
  token_t slot_token;
  logic pre_negate;
  logic [1:0] pre_dir[CELL_LATENCY];
  token_t token_ahead;

  assign phase_ahead = phase_after(phase, 1);
  assign slot_ahead  = SLOT[UNIT][phase_ahead];

  always_comb begin
    token_ahead = '0;
    for (int residue = 0; residue < PERIOD; residue++) begin
      if (int'(phase_ahead) == residue) token_ahead = token_pipe[TOKEN_POSITION[residue]];
    end
  end

  always_ff @(posedge clk) begin
    if (!stage_rst_n) begin
      slot <= '0;
      slot_token <= '0;
    end else begin
      slot <= slot_ahead;
      slot_token <= token_ahead;
    end
  end

  always_ff @(posedge clk) slot_lag1 <= LAG1_SLOT[phase_ahead];

  // X FETCH
  // The x words of other units cross the array, so the unit registers the selected word and
  // registers it again behind the row select, and the row words take only the second register.
  // Two registers keep the cells of a column 19 cycles apart. At 18, a multiple of 3, a column
  // would visit only a third of the phases, and twelve units could not hold the schedule. The
  // selects are looked up a cycle before they are used.
  fetch_t fetch_ahead;
  logic fetch_row;
  logic [COL_W-1:0] fetch_col;
  cword_t unit_word;
  cword_t start_x;

  always_ff @(posedge clk) begin
    fetch_ahead.from_row <= SLOT[UNIT][phase_after(phase, X_DELAY+1)].stage == '0;
    fetch_ahead.col <= SLOT[UNIT][phase_after(phase, X_DELAY+1)].col;
    fetch_ahead.source <= UNIT_W'(UNIT_SOURCE[UNIT][phase_after(phase, X_DELAY+1)]);
  end

  always_ff @(posedge clk) begin
    unit_word <= unit_x[fetch_ahead.source];
    fetch_row <= fetch_ahead.from_row;
    fetch_col <= fetch_ahead.col;
  end

  always_ff @(posedge clk) begin
    start_x <= fetch_row ? row_x[fetch_col] : unit_word;
  end

  // DIRECTIONS OF THE LAST CYCLE
  // The boundary drives the directions of the current cycle unregistered, and they are
  // registered here as they arrive.
  logic lag_negate;
  logic [CORDIC_ITER-1:0] lag_first;
  logic [CORDIC_ITER-1:0] lag_second;

  always_ff @(posedge clk) begin
    lag_negate <= live_negate;
    lag_first  <= live_first;
    lag_second <= live_second;
  end

  // CELL START
  op_tag_t op_tag[CELL_LATENCY];
  op_tag_t stage_tag[CELL_LATENCY];
  logic start_negate;

  always_comb begin
    op_tag[0].busy = slot.valid;
    op_tag[0].lag1 = slot_lag1;
    op_tag[0].token = slot_token;
    op_tag[0].token.valid = slot.valid && slot_token.valid;
    op_tag[0].stage = slot.stage;
    op_tag[0].col = slot.col;
    for (int position = 1; position < CELL_LATENCY; position++) begin
      op_tag[position] = stage_tag[position-1];
    end
    start_negate = slot_lag1 ? lag_negate : pre_negate;
  end

  always_ff @(posedge clk) begin
    if (!stage_rst_n) begin
      for (int position = 0; position < CELL_LATENCY; position++) stage_tag[position] <= '0;
    end else begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        stage_tag[position] <= op_tag[position];
      end
    end
  end

  // DIRECTIONS
  // A cell one cycle behind its boundary takes the boundary directions of the last cycle. Every
  // other cell picks them from the row registers of the boundary one stage early, which keeps the
  // row select out of the adder paths.
  logic [CELL_LATENCY-1:0][1:0] dir_use;

  always_ff @(posedge clk) begin
    pre_negate <= negate[slot_ahead.stage];
    pre_dir[0] <= position_dirs(dir_first[slot_ahead.stage], 0);
    for (int position = 1; position < CELL_LATENCY; position++) begin
      if (position <= COMP_POSITION)
        pre_dir[position] <= position_dirs(dir_first[op_tag[position-1].stage], position);
      else pre_dir[position] <= position_dirs(dir_second[op_tag[position-1].stage], position);
    end
  end

  always_comb begin
    for (int position = 0; position < CELL_LATENCY; position++) begin
      if (!op_tag[position].lag1) dir_use[position] = pre_dir[position];
      else if (position <= COMP_POSITION) dir_use[position] = position_dirs(lag_first, position);
      else dir_use[position] = position_dirs(lag_second, position);
    end
  end

  // FIRST ENGINE
  word_t first_x;
  word_t first_y;
  logic [FIRST_STAGES-2:0][1:0] unused_dir_first;
  logic [SECOND_STAGES-2:0][1:0] unused_dir_re;
  logic [SECOND_STAGES-2:0][1:0] unused_dir_im;

  tgl_cordic_chain #(
      .W(W),
      .FIRST(0),
      .STAGES(FIRST_STAGES - 2),
      .HEAD(1'b1),
      .VECTORING(1'b0)
  ) u_first (
      .clk    (clk),
      .x_in   (start_x.re),
      .y_in   (start_x.im),
      .negate (start_negate),
      .dir_in (dir_use[FIRST_STAGES-2:0]),
      .dir_out(unused_dir_first),
      .x_out  (first_x),
      .y_out  (first_y)
  );

  // STATE READ
  cword_t state[PERIOD];
  cword_t state_read;

  cword_t state_stored;

  always_comb begin
    state_stored = '0;
    for (int residue = 0; residue < PERIOD; residue++) begin
      if (int'(phase_read) == residue) state_stored = state[residue];
    end
  end

  always_ff @(posedge clk) begin
    if (op_tag[READ_STAGE].token.first)
      state_read <= initial_state(op_tag[READ_STAGE].stage, op_tag[READ_STAGE].col);
    else state_read <= state_stored;
  end

  // COMPENSATION AND ITERATION 0 OF THE REAL ROTATIONS
  logic [1:0][W-1:0] start_re;
  logic [1:0][W-1:0] start_im;

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b1)
  ) u_comp_re (
      .clk      (clk),
      .base     (first_x),
      .other    (first_y),
      .subtract (dir_use[COMP_POSITION][0]),
      .addend   (state_read.re),
      .out_value(start_re)
  );

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b1)
  ) u_comp_im (
      .clk      (clk),
      .base     (first_y),
      .other    (first_x),
      .subtract (!dir_use[COMP_POSITION][0]),
      .addend   (state_read.im),
      .out_value(start_im)
  );

  // SECOND ENGINES
  word_t re_x;
  word_t re_y;
  word_t im_x;
  word_t im_y;

  tgl_cordic_chain #(
      .W(W),
      .FIRST(1),
      .STAGES(SECOND_STAGES - 1),
      .HEAD(1'b0),
      .VECTORING(1'b0)
  ) u_re (
      .clk    (clk),
      .x_in   (start_re[0]),
      .y_in   (start_re[1]),
      .negate (1'b0),
      .dir_in (dir_use[CELL_LATENCY-2:FIRST_STAGES]),
      .dir_out(unused_dir_re),
      .x_out  (re_x),
      .y_out  (re_y)
  );

  tgl_cordic_chain #(
      .W(W),
      .FIRST(1),
      .STAGES(SECOND_STAGES - 1),
      .HEAD(1'b0),
      .VECTORING(1'b0)
  ) u_im (
      .clk    (clk),
      .x_in   (start_im[0]),
      .y_in   (start_im[1]),
      .negate (1'b0),
      .dir_in (dir_use[CELL_LATENCY-2:FIRST_STAGES]),
      .dir_out(unused_dir_im),
      .x_out  (im_x),
      .y_out  (im_y)
  );

  // FINAL COMPENSATION
  logic   second_dir_last;
  cword_t state_new;

  assign second_dir_last = dir_use[CELL_LATENCY-1][0];

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b0)
  ) u_state_re (
      .clk      (clk),
      .base     (re_x),
      .other    (re_y),
      .subtract (second_dir_last),
      .addend   ('0),
      .out_value(state_new.re)
  );

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b0)
  ) u_state_im (
      .clk      (clk),
      .base     (im_x),
      .other    (im_y),
      .subtract (second_dir_last),
      .addend   ('0),
      .out_value(state_new.im)
  );

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b0)
  ) u_x_re (
      .clk      (clk),
      .base     (re_y),
      .other    (re_x),
      .subtract (!second_dir_last),
      .addend   ('0),
      .out_value(x_out.re)
  );

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b0)
  ) u_x_im (
      .clk      (clk),
      .base     (im_y),
      .other    (im_x),
      .subtract (!second_dir_last),
      .addend   ('0),
      .out_value(x_out.im)
  );

  // STATE WRITE
  token_t done_token;
  logic [STAGE_W-1:0] done_stage;
  logic [COL_W-1:0] done_col;

  assign done_token = stage_tag[CELL_LATENCY-1].token;
  assign done_stage = stage_tag[CELL_LATENCY-1].stage;
  assign done_col   = stage_tag[CELL_LATENCY-1].col;

  always_ff @(posedge clk) begin
    for (int residue = 0; residue < PERIOD; residue++) begin
      if (int'(phase_write) == residue && done_token.valid) begin
        if (done_token.update) state[residue] <= state_new;
        else if (done_token.first) state[residue] <= initial_state(done_stage, done_col);
      end
    end
  end

  // FINAL VALUES
  // A held last row leaves with the state it read, an updating one with the rotated state.
  always_comb begin
    if (done_token.valid && done_token.last && done_token.update) begin
      out_valid = 1'b1;
      out_stage = done_stage;
      out_col   = done_col;
      out_value = state_new;
    end else begin
      out_valid = op_tag[COMP_POSITION].token.valid && op_tag[COMP_POSITION].token.last &&
          !op_tag[COMP_POSITION].token.update;
      out_stage = op_tag[COMP_POSITION].stage;
      out_col = op_tag[COMP_POSITION].col;
      out_value = state_read;
    end
  end

endmodule
