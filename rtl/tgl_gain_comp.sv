// Registered CORDIC gain compensation, with the last iteration and an addend folded into one sum.
module tgl_gain_comp #(
    parameter int W = 28,
    parameter int ITER = 15,  // index of the folded iteration
    parameter bit FOLD_ITER = 1'b1,
    parameter bit ADDEND = 1'b0,  // out_value[0] adds the addend and out_value[1] subtracts it
    localparam int NUM_OUT = ADDEND ? 2 : 1
) (
    input logic clk,
    input logic signed [W-1:0] base,
    input logic signed [W-1:0] other,  // partner word of the folded iteration
    input logic subtract,  // folded iteration takes base - (other >>> ITER)
    input logic signed [W-1:0] addend,
    output logic [NUM_OUT-1:0][W-1:0] out_value
);

  import tgl_pkg::CORDIC_KINV;
  import tgl_pkg::CORDIC_KINV_W;

  localparam int SUM_W = W + CORDIC_KINV_W + 2;
  localparam int COMP_SHIFT = 16;
  localparam logic signed [SUM_W-1:0] KINV = SUM_W'(CORDIC_KINV);
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (COMP_SHIFT - 1);

  // Both products stay separate so synthesis can merge them into one carry-save tree.
  logic signed [SUM_W-1:0] base_scaled;
  logic signed [SUM_W-1:0] step_scaled;
  logic signed [SUM_W-1:0] addend_wide;
  logic signed [SUM_W-1:0] sum_plus;
  logic signed [SUM_W-1:0] sum_minus;

  always_comb begin
    base_scaled = SUM_W'(base) * KINV;
    step_scaled = FOLD_ITER ? SUM_W'(other >>> ITER) * KINV : '0;
    addend_wide = ADDEND ? (SUM_W'(addend) <<< COMP_SHIFT) : '0;
    if (subtract) begin
      sum_plus  = base_scaled - step_scaled + HALF + addend_wide;
      sum_minus = base_scaled - step_scaled + HALF - addend_wide;
    end else begin
      sum_plus  = base_scaled + step_scaled + HALF + addend_wide;
      sum_minus = base_scaled + step_scaled + HALF - addend_wide;
    end
  end

  always_ff @(posedge clk) begin
    out_value[0] <= W'(sum_plus >>> COMP_SHIFT);
    if (ADDEND) out_value[NUM_OUT-1] <= W'(sum_minus >>> COMP_SHIFT);
  end

endmodule
