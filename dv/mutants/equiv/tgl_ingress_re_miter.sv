// Miter of RE ingress with and without a fault, with the state of both copies compared.
module tgl_ingress_re_miter (
    input logic clk,
    input logic rst_n,
    input logic dp_reset
);

  logic differ;  // a port or a register other than pend_ready differs
  logic pend_valid;
  logic gold_pend_ready;
  logic gate_pend_ready;
  logic gold_trigger;
  logic gate_trigger;

  // The data inputs are left open, so each is a free value in every cycle and shared by the copies.
  tgl_ingress_re_pair u_pair (
      .\in_clk            (clk),
      .\in_rst_n          (rst_n),
      .\in_dp_reset       (dp_reset),
      .\gold_pend_valid   (pend_valid),
      .\gold.pend_ready   (gold_pend_ready),
      .\gate.pend_ready   (gate_pend_ready),
      .\gold_ctx.trigger  (gold_trigger),
      .\gate_ctx.trigger  (gate_trigger),
      .trigger            (differ)
  );

  // COMMON START STATE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!differ && gold_pend_ready == gate_pend_ready);

  // EQUAL STATE AND PORTS
  always_comb assert (!differ);

  always_comb assert (!pend_valid || gold_pend_ready == gate_pend_ready);

  // REACHED STATES
  // The fault shows in pend_ready during a reset, and a run is still triggered in both copies
  // afterwards.
  logic reset;
  logic faulted = 1'b0;

  assign reset = !rst_n || dp_reset;

  always_ff @(posedge clk) if (gold_pend_ready != gate_pend_ready) faulted <= 1'b1;

  always_comb cover (!reset && gold_pend_ready != gate_pend_ready);

  always_comb cover (faulted && !reset && gold_trigger && gate_trigger);

endmodule
