// Pipelined integer square root by restoring digit recurrence, one result bit per stage.
module tgl_isqrt #(
    parameter int IN_W = 30,  // input width, unsigned
    parameter int OUT_W = (IN_W + 1) / 2  // result width
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_value,
    output logic             out_valid,
    output logic [OUT_W-1:0] out_value
);

  localparam int LATENCY = OUT_W;
  localparam int RAD_W = 2 * OUT_W;  // radicand padded to whole digit pairs
  localparam int REM_W = OUT_W + 2;

  typedef struct packed {
    logic [RAD_W-1:0] radicand;   // digit pairs still to bring down, top first
    logic [REM_W-1:0] remainder;
    logic [OUT_W-1:0] root;
  } step_t;

  function automatic step_t digit_step(input step_t current);
    step_t next;
    logic [REM_W+1:0] trial;
    logic [REM_W+1:0] partial;
    partial = {current.remainder, current.radicand[RAD_W-1-:2]};
    trial = partial - (REM_W + 2)'({current.root, 2'b01});
    next.radicand = current.radicand << 2;
    if (!trial[REM_W+1]) begin
      next.remainder = REM_W'(trial);
      next.root = {current.root[OUT_W-2:0], 1'b1};
    end else begin
      next.remainder = REM_W'(partial);
      next.root = {current.root[OUT_W-2:0], 1'b0};
    end
    return next;
  endfunction

  // DIGIT PIPELINE
  step_t step_start;
  step_t step_pipe[LATENCY];
  logic [LATENCY-1:0] valid_pipe;

  always_comb begin
    step_start.radicand = RAD_W'(in_value);
    step_start.remainder = '0;
    step_start.root = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    step_pipe[0] <= digit_step(step_start);
    for (int stage = 1; stage < LATENCY; stage++)
    step_pipe[stage] <= digit_step(step_pipe[stage-1]);
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_value = step_pipe[LATENCY-1].root;

endmodule
