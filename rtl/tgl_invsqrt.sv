// Pipelined shift-and-add inverse square root of rho^2, four normalization steps a stage.
module tgl_invsqrt
  import tgl_pkg::*;
(
    input  logic                 clk,
    input  logic                 reset,
    input  logic                 in_valid,
    input  logic [   RHO2_W-1:0] in_value,   // not 0
    output logic                 out_valid,
    output logic [INVSQRT_W-1:0] out_value   // U5.18
);

  localparam int LEAD_STEPS = 2;  // steps behind the normalization
  localparam int STEPS_PER_STAGE = 4;
  localparam int TAIL_STEPS = 2;  // steps ahead of the rounding
  localparam int STEP_STAGES = (INVSQRT_ITER - LEAD_STEPS - TAIL_STEPS) / STEPS_PER_STAGE;
  localparam int TAIL_FIRST = LEAD_STEPS + STEP_STAGES * STEPS_PER_STAGE + 1;
  localparam int LATENCY = STEP_STAGES + 2;
  localparam int LEAD_W = $clog2(RHO2_W);
  localparam int X_W = RHO2_W;  // x stays below 2^32
  localparam int TRIAL_W = X_W + 2;  // three addends below 2^32
  localparam int Y_W = INVSQRT_W + 1;
  localparam int Y_START = 1 << 22;
  localparam int ROUND_BASE = 10;
  localparam int SCALE_LEAD = $clog2(RHO2_MIN);
  localparam int SCALE_HALF = RHO2_SCALE / 2;

  if (TAIL_FIRST + TAIL_STEPS - 1 != INVSQRT_ITER) begin : g_step_error
    $error(
        "tgl_invsqrt: %0d iterations do not split into stages of %0d", INVSQRT_ITER, STEPS_PER_STAGE
    );
  end

  typedef struct packed {
    logic [X_W-1:0]    x;
    logic [Y_W-1:0]    y;
    logic [LEAD_W-1:0] half_shift;  // s / 2 of the normalization
  } state_t;

  // Each step takes its decision from the carry out of bit 31 of its own adder, so no comparator sits
  // between the steps of a stage.
  function automatic state_t step(input state_t current, input int i);
    state_t next;
    logic [TRIAL_W-1:0] trial;

    trial = TRIAL_W'(current.x) + TRIAL_W'(current.x >> (i - 1)) + TRIAL_W'(current.x >> (2 * i));
    next  = current;
    if (trial[TRIAL_W-1:X_W] == '0) begin
      next.x = trial[X_W-1:0];
      next.y = current.y + (current.y >> i);
    end
    return next;
  endfunction

  function automatic state_t stage_steps(input state_t current, input int first, input int count);
    state_t next;

    next = current;
    for (int offset = 0; offset < count; offset++) next = step(next, first + offset);
    return next;
  endfunction

  // NORMALIZE
  // A value below RHO2_MIN stands for itself times 2^10. Its normalized mantissa is the same, so only
  // the final shift changes, which keeps the scaling off the path through the shifter.
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] shift;
  logic [LEAD_W-1:0] half_shift;
  state_t normalized;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < RHO2_W; bit_index++) begin
      if (in_value[bit_index]) lead = LEAD_W'(bit_index);
    end
    shift = LEAD_W'(RHO2_W - 1) - lead;
    shift[0] = 1'b0;
    half_shift = shift >> 1;
    if (lead < LEAD_W'(SCALE_LEAD)) half_shift = half_shift - LEAD_W'(SCALE_HALF);
    normalized.x = in_value << shift;
    normalized.y = Y_W'(Y_START);
    normalized.half_shift = half_shift;
  end

  // STEPS
  state_t state_pipe[STEP_STAGES+1];
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (reset) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    state_pipe[0] <= stage_steps(normalized, 1, LEAD_STEPS);
    for (int stage = 0; stage < STEP_STAGES; stage++) begin
      state_pipe[stage+1] <=
          stage_steps(state_pipe[stage], LEAD_STEPS + STEPS_PER_STAGE * stage + 1, STEPS_PER_STAGE);
    end
  end

  // ROUND
  state_t tail;
  logic [LEAD_W-1:0] round_shift;
  logic [Y_W:0] rounded;

  always_comb begin
    tail = stage_steps(state_pipe[STEP_STAGES], TAIL_FIRST, TAIL_STEPS);
    round_shift = LEAD_W'(ROUND_BASE) - state_pipe[STEP_STAGES].half_shift;
    if (round_shift == '0) rounded = (Y_W + 1)'(tail.y);
    else rounded = ((Y_W + 1)'(tail.y) + ((Y_W + 1)'(1) << (round_shift - 1))) >> round_shift;
  end

  always_ff @(posedge clk) begin
    if (|rounded[Y_W:INVSQRT_W]) out_value <= '1;
    else out_value <= rounded[INVSQRT_W-1:0];
  end

  assign out_valid = valid_pipe[LATENCY-1];

endmodule
