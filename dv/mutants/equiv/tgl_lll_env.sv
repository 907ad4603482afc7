// Inputs that the engine gives the reduction loop, as assumptions for its fault proofs.
module tgl_lll_env
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic               clk,
    input  logic               reset,
    input  logic               start,
    input  logic [COUNT_W-1:0] n,
    input  logic [  CAP_W-1:0] cap,
    input  logic [        2:0] state,   // of the original copy
    output logic               settled  // out of the first reset
);

  // RESETS
  // A reset is held for two cycles or more, from rst_n or from the datapath reset.
  logic [1:0] reset_q;
  logic [1:0] step = '0;

  always_ff @(posedge clk) begin
    reset_q <= {reset_q[0], reset};
    if (step != 2'd3) step <= step + 1'b1;
  end

  assign settled = step >= 2'd2;

  always_comb assume (settled || reset);

  always_comb assume (!settled || reset_q[1] || !reset_q[0] || reset);

  // CONTEXT
  // The engine starts the loop once per context, after the loop is done, and holds the header of
  // the context until the next one loads. A header of more than 8 layers gives n = 16.
  localparam logic [2:0] LOOP_RUN = 3'd1;  // encodings of tgl_lll_loop
  localparam logic [2:0] LOOP_SWAP = 3'd2;
  localparam logic [2:0] LOOP_CLEAN = 3'd3;

  logic               running;
  logic [COUNT_W-1:0] n_q;
  logic [  CAP_W-1:0] cap_q;

  assign running = state == LOOP_RUN || state == LOOP_SWAP || state == LOOP_CLEAN;

  always_ff @(posedge clk) begin
    n_q   <= n;
    cap_q <= cap;
  end

  always_comb assume (!start || !running);

  always_comb assume (step == '0 || !running || (n == n_q && cap == cap_q));

  always_comb assume (n <= COUNT_W'(DIM));

endmodule
