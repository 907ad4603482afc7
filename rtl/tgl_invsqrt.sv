// Pipelined shift-and-add inverse square root of rho^2, two normalization steps a stage.
module tgl_invsqrt
  import tgl_pkg::*;
(
    input  logic                 clk,
    input  logic                 reset,
    input  logic                 in_valid,
    input  logic [   RHO2_W-1:0] in_value,   // at least RHO2_MIN
    output logic                 out_valid,
    output logic [INVSQRT_W-1:0] out_value   // U5.18
);

  localparam int STEPS_PER_STAGE = 2;
  localparam int STEP_STAGES = INVSQRT_ITER / STEPS_PER_STAGE;
  localparam int LATENCY = STEP_STAGES + 2;
  localparam int LEAD_W = $clog2(RHO2_W);
  localparam int X_W = RHO2_W;  // x stays below 2^32
  localparam int TRIAL_W = X_W + 2;  // three addends below 2^32
  localparam int Y_W = INVSQRT_W + 1;
  localparam int Y_START = 1 << 22;
  localparam int ROUND_BASE = 10;

  if (INVSQRT_ITER % STEPS_PER_STAGE != 0) begin : g_step_error
    $error(
        "tgl_invsqrt: %0d iterations do not split into stages of %0d", INVSQRT_ITER, STEPS_PER_STAGE
    );
  end

  typedef struct packed {
    logic [X_W-1:0]    x;
    logic [Y_W-1:0]    y;
    logic [LEAD_W-1:0] half_shift;  // s / 2 of the normalization
  } state_t;

  // x + (x >> (i-1)) + (x >> 2i) with the carries above bit 31 kept apart
  function automatic logic [TRIAL_W-1:0] trial(input logic [X_W-1:0] x, input int i);
    return TRIAL_W'(x) + TRIAL_W'(x >> (i - 1)) + TRIAL_W'(x >> (2 * i));
  endfunction

  // The second step is evaluated for both outcomes of the first, so only its own carry-out
  // selects the result.
  function automatic state_t step_pair(input state_t current, input int i);
    state_t next;
    logic [TRIAL_W-1:0] first;
    logic [TRIAL_W-1:0] second_kept;
    logic [TRIAL_W-1:0] second_taken;
    logic [Y_W-1:0] y_first;
    logic [Y_W-1:0] y_kept;
    logic [Y_W-1:0] y_taken;
    logic first_fits;
    logic kept_fits;
    logic taken_fits;

    first = trial(current.x, i);
    second_kept = trial(current.x, i + 1);
    second_taken = trial(first[X_W-1:0], i + 1);
    first_fits = first[TRIAL_W-1:X_W] == '0;
    kept_fits = second_kept[TRIAL_W-1:X_W] == '0;
    taken_fits = second_taken[TRIAL_W-1:X_W] == '0;

    y_first = current.y + (current.y >> i);
    y_kept = current.y + (current.y >> (i + 1));
    y_taken = y_first + (y_first >> (i + 1));

    next = current;
    if (first_fits) begin
      next.x = taken_fits ? second_taken[X_W-1:0] : first[X_W-1:0];
      next.y = taken_fits ? y_taken : y_first;
    end else if (kept_fits) begin
      next.x = second_kept[X_W-1:0];
      next.y = y_kept;
    end
    return next;
  endfunction

  // NORMALIZE
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] shift;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < RHO2_W; bit_index++) begin
      if (in_value[bit_index]) lead = LEAD_W'(bit_index);
    end
    shift = LEAD_W'(RHO2_W - 1) - lead;
    shift[0] = 1'b0;
  end

  // STEPS
  state_t state_pipe[STEP_STAGES+1];
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (reset) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    state_pipe[0].x <= in_value << shift;
    state_pipe[0].y <= Y_W'(Y_START);
    state_pipe[0].half_shift <= shift >> 1;
    for (int stage = 0; stage < STEP_STAGES; stage++) begin
      state_pipe[stage+1] <= step_pair(state_pipe[stage], STEPS_PER_STAGE * stage + 1);
    end
  end

  // ROUND
  logic [LEAD_W-1:0] round_shift;
  logic [Y_W:0] rounded;

  always_comb begin
    round_shift = LEAD_W'(ROUND_BASE) - state_pipe[STEP_STAGES].half_shift;
    if (round_shift == '0) rounded = (Y_W + 1)'(state_pipe[STEP_STAGES].y);
    else
      rounded = ((Y_W + 1)'(state_pipe[STEP_STAGES].y) + ((Y_W + 1)'(1) << (round_shift - 1))) >>
          round_shift;
  end

  always_ff @(posedge clk) begin
    if (|rounded[Y_W:INVSQRT_W]) out_value <= '1;
    else out_value <= rounded[INVSQRT_W-1:0];
  end

  assign out_valid = valid_pipe[LATENCY-1];

endmodule
