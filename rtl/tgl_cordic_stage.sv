// One registered CORDIC stage of COUNT shift-add iterations, in vectoring or rotation mode.
module tgl_cordic_stage #(
    parameter int W = 28,
    parameter int FIRST = 0,  // index of the first iteration
    parameter int COUNT = 2,
    parameter bit VECTORING = 1'b0,
    parameter bit NEGATE = 1'b0  // negate both inputs ahead of the iterations when negate is set
) (
    input  logic                    clk,
    input  logic signed [    W-1:0] x_in,
    input  logic signed [    W-1:0] y_in,
    input  logic                    negate,
    input  logic        [COUNT-1:0] dir_in,   // rotation mode, 1 for d = +1
    output logic        [COUNT-1:0] dir_out,  // directions of this cycle, before the register
    output logic signed [    W-1:0] x_out,
    output logic signed [    W-1:0] y_out
);

  logic signed [W-1:0] x_step[COUNT+1];
  logic signed [W-1:0] y_step[COUNT+1];

  always_comb begin
    if (NEGATE && negate) begin
      x_step[0] = -x_in;
      y_step[0] = -y_in;
    end else begin
      x_step[0] = x_in;
      y_step[0] = y_in;
    end

    // d = +1 moves y up toward zero, so vectoring takes it when y < 0
    for (int n = 0; n < COUNT; n++) begin
      dir_out[n] = VECTORING ? y_step[n][W-1] : dir_in[n];
      if (dir_out[n]) begin
        x_step[n+1] = x_step[n] - (y_step[n] >>> (FIRST + n));
        y_step[n+1] = y_step[n] + (x_step[n] >>> (FIRST + n));
      end else begin
        x_step[n+1] = x_step[n] + (y_step[n] >>> (FIRST + n));
        y_step[n+1] = y_step[n] - (x_step[n] >>> (FIRST + n));
      end
    end
  end

  always_ff @(posedge clk) begin
    x_out <= x_step[COUNT];
    y_out <= y_step[COUNT];
  end

endmodule
