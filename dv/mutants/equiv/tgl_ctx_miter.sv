// Miter of the context store with and without a fault, compared outside reset.
module tgl_ctx_miter
  import tgl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dp_reset
);

  logic                  differ;
  logic [MAX_LEVELS-1:0] gold_valid;

  tgl_ctx_pair u_pair (
      .\in_clk           (clk),
      .\in_rst_n         (rst_n),
      .\in_ctl.dp_reset  (dp_reset),
      .\gold_kb_ld.valid (gold_valid),
      .trigger           (differ)
  );

  // RESETS
  // A reset is held for two cycles or more, from rst_n or from the datapath reset.
  logic       reset;
  logic [1:0] reset_q;
  logic [1:0] step = '0;

  assign reset = !rst_n || dp_reset;

  always_ff @(posedge clk) begin
    reset_q <= {reset_q[0], reset};
    if (step != 2'd3) step <= step + 1'b1;
  end

  logic reset_ok;

  assign reset_ok = reset_q[1] || !reset_q[0] || reset;

  always_comb assume (step >= 2'd2 || !rst_n);

  always_comb assume (step < 2'd2 || reset_ok);

  // OUTPUTS
  always_comb if (step >= 2'd2 && !reset) assert (!differ);

  always_comb cover (step == 2'd3 && !reset && gold_valid != '0);

endmodule
