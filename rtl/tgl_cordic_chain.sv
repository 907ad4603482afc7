// Pipelined CORDIC engine of registered stages with two iterations each.
module tgl_cordic_chain #(
    parameter int W = 28,
    parameter int FIRST = 0,  // index of the first iteration
    parameter int STAGES = 7,  // stages of two iterations
    parameter bit HEAD = 1'b0,  // one-iteration stage with the negate ahead of the others
    parameter bit VECTORING = 1'b0
) (
    input  logic                               clk,
    input  logic signed [          W-1:0]      x_in,
    input  logic signed [          W-1:0]      y_in,
    input  logic                               negate,   // used by the head stage only
    input  logic        [STAGES+HEAD-1:0][1:0] dir_in,   // rotation mode, per stage, 1 for d = +1
    output logic        [STAGES+HEAD-1:0][1:0] dir_out,  // per stage, before its register
    output logic signed [          W-1:0]      x_out,
    output logic signed [          W-1:0]      y_out
);

  localparam int DEPTH = STAGES + int'(HEAD);

  logic signed [W-1:0] x_stage[DEPTH+1];
  logic signed [W-1:0] y_stage[DEPTH+1];

  assign x_stage[0] = x_in;
  assign y_stage[0] = y_in;

  // HEAD STAGE
  if (HEAD) begin : g_head
    logic [0:0] head_dir;
    logic unused_dir_in;

    tgl_cordic_stage #(
        .W(W),
        .FIRST(FIRST),
        .COUNT(1),
        .VECTORING(VECTORING),
        .NEGATE(1'b1)
    ) u_stage (
        .clk    (clk),
        .x_in   (x_stage[0]),
        .y_in   (y_stage[0]),
        .negate (negate),
        .dir_in (dir_in[0][0]),
        .dir_out(head_dir),
        .x_out  (x_stage[1]),
        .y_out  (y_stage[1])
    );

    assign dir_out[0] = {1'b0, head_dir};
    assign unused_dir_in = dir_in[0][1];
  end else begin : g_no_head
    logic unused_negate;

    assign unused_negate = negate;
  end

  // DOUBLE STAGES
  for (genvar stage = int'(HEAD); stage < DEPTH; stage++) begin : g_stage
    tgl_cordic_stage #(
        .W(W),
        .FIRST(FIRST + int'(HEAD) + 2 * (stage - int'(HEAD))),
        .COUNT(2),
        .VECTORING(VECTORING),
        .NEGATE(1'b0)
    ) u_stage (
        .clk    (clk),
        .x_in   (x_stage[stage]),
        .y_in   (y_stage[stage]),
        .negate (1'b0),
        .dir_in (dir_in[stage]),
        .dir_out(dir_out[stage]),
        .x_out  (x_stage[stage+1]),
        .y_out  (y_stage[stage+1])
    );
  end

  assign x_out = x_stage[DEPTH];
  assign y_out = y_stage[DEPTH];

endmodule
