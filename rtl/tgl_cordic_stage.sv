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

  logic signed [W-1:0] x_start;
  logic signed [W-1:0] y_start;
  logic signed [W-1:0] x_next;
  logic signed [W-1:0] y_next;

  always_comb begin
    if (NEGATE && negate) begin
      x_start = -x_in;
      y_start = -y_in;
    end else begin
      x_start = x_in;
      y_start = y_in;
    end
  end

  if (!VECTORING && COUNT == 2) begin : g_merged
    // MERGED ROTATION PAIR
    // Both iterations of each output are summed in one carry network. The second shift of a first
    // result is taken as the shifted parts plus the carry out of their low bits, which equals the
    // shifted sum because the first iteration never overflows the word.
    localparam int SHIFT = FIRST;
    localparam int NEXT = FIRST + 1;  // shift of the second iteration

    logic [1:0] dir;
    logic signed [W-1:0] x_shift;
    logic signed [W-1:0] y_shift;
    logic signed [W-1:0] x_shift_next;
    logic signed [W-1:0] y_shift_next;
    logic signed [W-1:0] x_shift_both;  // x0 >>> (SHIFT + NEXT)
    logic signed [W-1:0] y_shift_both;
    logic [NEXT:0] x_low;  // low bits of the first iteration, carry on top
    logic [NEXT:0] y_low;
    logic x_carry;
    logic y_carry;

    assign dir = dir_in;
    assign dir_out = dir_in;

    always_comb begin
      x_shift = x_start >>> SHIFT;
      y_shift = y_start >>> SHIFT;
      x_shift_next = x_start >>> NEXT;
      y_shift_next = y_start >>> NEXT;
      x_shift_both = x_shift >>> NEXT;
      y_shift_both = y_shift >>> NEXT;

      // carries into bit NEXT of the first iteration
      x_low = {1'b0, x_start[NEXT-1:0]} + {1'b0, y_shift[NEXT-1:0] ^ {NEXT{dir[0]}}} +
          (NEXT + 1)'(dir[0]);
      y_low = {1'b0, y_start[NEXT-1:0]} + {1'b0, x_shift[NEXT-1:0] ^ {NEXT{!dir[0]}}} +
          (NEXT + 1)'(!dir[0]);
      x_carry = x_low[NEXT];
      y_carry = y_low[NEXT];

      // an inverted term and a one stand for each subtraction
      x_next = x_start + (y_shift ^ {W{dir[0]}}) + (y_shift_next ^ {W{dir[1]}}) +
          (x_shift_both ^ {W{!dir[0] ^ dir[1]}}) + W'(dir[0]) + W'(dir[1]) + W'(y_carry ^ dir[1]);
      y_next = y_start + (x_shift ^ {W{!dir[0]}}) + (x_shift_next ^ {W{!dir[1]}}) +
          (y_shift_both ^ {W{dir[0] ^ !dir[1]}}) + W'(!dir[0]) + W'(!dir[1]) +
          W'(x_carry ^ !dir[1]);
    end
  end else begin : g_iterate
    // ITERATIONS IN TURN
    logic signed [W-1:0] x_step[COUNT+1];
    logic signed [W-1:0] y_step[COUNT+1];

    // d = +1 moves y up toward zero, so vectoring takes it when y < 0
    always_comb begin
      x_step[0] = x_start;
      y_step[0] = y_start;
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
      x_next = x_step[COUNT];
      y_next = y_step[COUNT];
    end
  end

  always_ff @(posedge clk) begin
    x_out <= x_next;
    y_out <= y_next;
  end

endmodule
