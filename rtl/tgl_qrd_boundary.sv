// Boundary cells of the QR array, one shared pair of vectoring engines for all eight rows.
module tgl_qrd_boundary
  import tgl_pkg::*;
  import tgl_qrd_sched_pkg::*;
  import tgl_qrd_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic    [    PHASE_W-1:0] phase,
    input  token_t  [TOKEN_DEPTH-1:0] token_pipe,
    input  cword_t                    row_x,                    // column 0 of the entering row
    input  cword_t                    unit_x     [ NUM_UNITS],
    input  params_t                   params     [NUM_STAGES],
    output logic    [ NUM_STAGES-1:0] negate,
    output logic    [CORDIC_ITER-1:0] dir_first  [NUM_STAGES],
    output logic    [CORDIC_ITER-1:0] dir_second [NUM_STAGES],
    output logic                      live_negate,              // directions of this cycle
    output logic    [CORDIC_ITER-1:0] live_first,
    output logic    [CORDIC_ITER-1:0] live_second,
    output logic                      out_valid,
    output logic    [    STAGE_W-1:0] out_stage,
    output word_t                     out_value                 // final diagonal, S13.14
);

  typedef int residue_map_t[PHASE_SLOTS];

  // unit that delivers x to the boundary starting at each residue
  function automatic residue_map_t sources_at();
    residue_map_t sources;
    for (int residue = 0; residue < PHASE_SLOTS; residue++) begin
      sources[residue] = (BOUNDARY_STAGE[residue] > 0) ? BOUNDARY_SOURCE[BOUNDARY_STAGE[residue]] : 0;
    end
    return sources;
  endfunction

  localparam residue_map_t SOURCE_AT = sources_at();

  // RESET STAGE
  logic stage_rst_n;

  always_ff @(posedge clk) stage_rst_n <= rst_n;

  // BOUNDARY START
  // The stage is registered one cycle ahead of the start. The x word of a later row comes from a
  // unit across the array, so it is selected and registered one cycle before the start, and the
  // source for that select is looked up a cycle earlier still.
  logic [PHASE_W-1:0] phase_ahead;
  logic start_busy;
  logic [STAGE_W-1:0] start_stage;
  logic [$clog2(NUM_UNITS)-1:0] fetch_source;
  cword_t unit_word;
  op_tag_t start_tag;
  cword_t start_x;

  assign phase_ahead = phase_after(phase, 1);

  always_ff @(posedge clk) begin
    if (!stage_rst_n) begin
      start_busy  <= 1'b0;
      start_stage <= '0;
    end else begin
      start_busy  <= BOUNDARY_STAGE[phase_ahead] >= 0;
      start_stage <= STAGE_W'(BOUNDARY_STAGE[phase_ahead]);
    end
  end

  always_ff @(posedge clk) begin
    fetch_source <= $clog2(NUM_UNITS)'(SOURCE_AT[phase_after(phase, BOUNDARY_X_DELAY+1)]);
    unit_word <= unit_x[fetch_source];
  end

  always_comb begin
    start_tag.busy  = start_busy;
    start_tag.lag1  = 1'b0;
    start_tag.token = '0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      if (int'(start_stage) == stage) start_tag.token = token_pipe[STAGE_START[stage]];
    end
    start_tag.token.valid = start_busy && start_tag.token.valid;
    start_tag.stage = start_stage;
    start_tag.col = COL_W'(start_stage);
    start_x = (start_stage == '0) ? row_x : unit_word;
  end

  // COMPLEX VECTORING
  word_t first_x;
  word_t first_y;
  op_tag_t first_tag[FIRST_STAGES];
  logic start_negate;
  logic [FIRST_STAGES-2:0][1:0] first_dir;  // position 0 is the negate and iteration 0

  assign start_negate = start_x.re[W-1];

  tgl_cordic_chain #(
      .W(W),
      .FIRST(0),
      .STAGES(FIRST_STAGES - 2),
      .HEAD(1'b1),
      .VECTORING(1'b1)
  ) u_first (
      .clk    (clk),
      .x_in   (start_x.re),
      .y_in   (start_x.im),
      .negate (start_negate),
      .dir_in ('0),
      .dir_out(first_dir),
      .x_out  (first_x),
      .y_out  (first_y)
  );

  always_ff @(posedge clk) begin
    if (!stage_rst_n) begin
      for (int stage = 0; stage < FIRST_STAGES; stage++) first_tag[stage] <= '0;
    end else begin
      first_tag[0] <= start_tag;
      for (int stage = 1; stage < FIRST_STAGES; stage++) first_tag[stage] <= first_tag[stage-1];
    end
  end

  // DIAGONAL READ
  word_t diagonal[NUM_STAGES];
  word_t diagonal_read;
  always_ff @(posedge clk) begin
    if (first_tag[READ_STAGE-1].token.first)
      diagonal_read <= W'(params[first_tag[READ_STAGE-1].stage].sigma);
    else diagonal_read <= diagonal[first_tag[READ_STAGE-1].stage];
  end

  // MAGNITUDE AND ITERATION 0 OF THE REAL VECTORING
  // The magnitude is never negative, so iteration 0 always takes d = -1.
  logic first_dir_last;
  logic [1:0][W-1:0] second_start;

  assign first_dir_last = first_y[W-1];

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b1)
  ) u_comp (
      .clk      (clk),
      .base     (first_x),
      .other    (first_y),
      .subtract (first_dir_last),
      .addend   (diagonal_read),
      .out_value(second_start)
  );

  // REAL VECTORING
  word_t second_x;
  word_t second_y;
  op_tag_t second_tag[SECOND_STAGES];
  logic [SECOND_STAGES-2:0][1:0] second_dir;

  tgl_cordic_chain #(
      .W(W),
      .FIRST(1),
      .STAGES(SECOND_STAGES - 1),
      .HEAD(1'b0),
      .VECTORING(1'b1)
  ) u_second (
      .clk    (clk),
      .x_in   (second_start[0]),
      .y_in   (second_start[1]),
      .negate (1'b0),
      .dir_in ('0),
      .dir_out(second_dir),
      .x_out  (second_x),
      .y_out  (second_y)
  );

  always_ff @(posedge clk) begin
    if (!stage_rst_n) begin
      for (int stage = 0; stage < SECOND_STAGES; stage++) second_tag[stage] <= '0;
    end else begin
      second_tag[0] <= first_tag[FIRST_STAGES-1];
      for (int stage = 1; stage < SECOND_STAGES; stage++) second_tag[stage] <= second_tag[stage-1];
    end
  end

  logic  second_dir_last;
  word_t diagonal_new;

  assign second_dir_last = second_y[W-1];

  tgl_gain_comp #(
      .W(W),
      .ITER(CORDIC_ITER - 1),
      .FOLD_ITER(1'b1),
      .ADDEND(1'b0)
  ) u_diagonal (
      .clk      (clk),
      .base     (second_x),
      .other    (second_y),
      .subtract (second_dir_last),
      .addend   ('0),
      .out_value(diagonal_new)
  );

  // DIRECTIONS PER ROW
  // Each stage writes its bits in the cycle it computes them, because a cell two cycles behind its
  // boundary picks them up one stage ahead of its use.
  always_ff @(posedge clk) begin
    if (start_tag.busy) begin
      negate[start_stage] <= start_negate;
      dir_first[start_stage][0] <= first_dir[0][0];
    end
    for (int stage = 1; stage < FIRST_STAGES - 1; stage++) begin
      if (first_tag[stage-1].busy)
        dir_first[first_tag[stage-1].stage][2*stage-1+:2] <= first_dir[stage];
    end
    if (first_tag[FIRST_STAGES-2].busy)
      dir_first[first_tag[FIRST_STAGES-2].stage][CORDIC_ITER-1] <= first_dir_last;

    if (first_tag[FIRST_STAGES-1].busy) dir_second[first_tag[FIRST_STAGES-1].stage][0] <= 1'b0;
    for (int stage = 0; stage < SECOND_STAGES - 1; stage++) begin
      if (first_tag_at_second(stage).busy)
        dir_second[first_tag_at_second(stage).stage][2*stage+1+:2] <= second_dir[stage];
    end
    if (second_tag[SECOND_STAGES-2].busy)
      dir_second[second_tag[SECOND_STAGES-2].stage][CORDIC_ITER-1] <= second_dir_last;
  end

  // DIRECTIONS OF THIS CYCLE
  // Cells that start one cycle after their boundary take these, registered in their own unit.
  always_comb begin
    live_negate   = start_negate;
    live_first[0] = first_dir[0][0];
    for (int stage = 1; stage < FIRST_STAGES - 1; stage++) begin
      live_first[2*stage-1+:2] = first_dir[stage];
    end
    live_first[CORDIC_ITER-1] = first_dir_last;
    live_second[0] = 1'b0;
    for (int stage = 0; stage < SECOND_STAGES - 1; stage++) begin
      live_second[2*stage+1+:2] = second_dir[stage];
    end
    live_second[CORDIC_ITER-1] = second_dir_last;
  end

  // tag of the operation in real vectoring stage n during this cycle
  function automatic op_tag_t first_tag_at_second(input int stage);
    return (stage == 0) ? first_tag[FIRST_STAGES-1] : second_tag[stage-1];
  endfunction

  // DIAGONAL WRITE
  token_t done_token;
  logic [STAGE_W-1:0] done_stage;

  assign done_token = second_tag[SECOND_STAGES-1].token;
  assign done_stage = second_tag[SECOND_STAGES-1].stage;

  always_ff @(posedge clk) begin
    if (done_token.valid && done_token.update) diagonal[done_stage] <= diagonal_new;
    else if (done_token.valid && done_token.first)
      diagonal[done_stage] <= W'(params[done_stage].sigma);
  end

  // FINAL VALUES
  // A held last row leaves with the diagonal it read, an updating one with the new diagonal.
  always_comb begin
    if (done_token.valid && done_token.last && done_token.update) begin
      out_valid = 1'b1;
      out_stage = done_stage;
      out_value = diagonal_new;
    end else begin
      out_valid = first_tag[FIRST_STAGES-2].token.valid && first_tag[FIRST_STAGES-2].token.last &&
          !first_tag[FIRST_STAGES-2].token.update;
      out_stage = first_tag[FIRST_STAGES-2].stage;
      out_value = diagonal_read;
    end
  end

endmodule
