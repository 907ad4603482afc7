// Miter of the reduction loop with and without a fault, with its arithmetic cut and its state compared.
module tgl_lll_miter
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input logic               clk,
    input logic               reset,
    input logic               start,
    input logic [COUNT_W-1:0] n,
    input logic [  CAP_W-1:0] cap,
    input logic               log_ready,
    input logic               clean_end,
    input logic               clean_overflow,

    // CUT RESULTS
    input logic                mu_zero,
    input logic                range_over,
    input logic                singular,
    input logic                pair_zero,
    input logic [SQUARE_W-1:0] a2,
    input logic [SQUARE_W-1:0] c2,
    input logic [SQUARE_W+1:0] b3,
    input logic                rotation_over,
    input logic                d_saturates
);

  // COPIES
  logic       differ;  // a port or a register other than s3_valid differs
  logic [2:0] state;
  logic       flush;
  logic       s2_valid;
  logic       gold_s3_valid;
  logic       gate_s3_valid;
  logic       swap_we;
  logic       clean;

  tgl_lll_pair u_pair (
      .\in_clk                  (clk),
      .\in_reset                (reset),
      .\in_start                (start),
      .\in_n                    (n),
      .\in_cap                  (cap),
      .\in_log_ready            (log_ready),
      .\in_clean_end            (clean_end),
      .\in_clean_overflow       (clean_overflow),
      .\in_cut_s5_mu_zero       (mu_zero),
      .\in_cut_s5_range_over    (range_over),
      .\in_cut_s5_singular      (singular),
      .\in_cut_s5_pair_zero     (pair_zero),
      .\in_cut_s5_a2            (a2),
      .\in_cut_s5_c2            (c2),
      .\in_cut_s5_b3            (b3),
      .\in_cut_x2_over          (rotation_over),
      .\in_cut_swap_d_saturates (d_saturates),
      .\gold_obs_state          (state),
      .\gold_obs_flush          (flush),
      .\gold_obs_s2_valid       (s2_valid),
      .\gold.obs_s3_valid       (gold_s3_valid),
      .\gate.obs_s3_valid       (gate_s3_valid),
      .\gold_swap_we            (swap_we),
      .\gold_clean              (clean),
      .trigger                  (differ)
  );

  logic settled;

  tgl_lll_env u_env (
      .clk    (clk),
      .reset  (reset),
      .start  (start),
      .n      (n),
      .cap    (cap),
      .state  (state),
      .settled(settled)
  );

  // INVARIANT
  // The invariant task proves this on the original copy under the same assumptions.
  always_comb if (settled) assume (!(flush && s2_valid));

  // COMMON START STATE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!differ && gold_s3_valid == gate_s3_valid);

  // EQUAL STATE AND PORTS
  // The faulty valid bit may differ only in the second cycle of a reset, where nothing reads it.
  always_comb assert (!differ && (reset || gold_s3_valid == gate_s3_valid));

  // REACH
  // After a swap and after a clean-up, a flush finds the next iteration in stage 3.
  logic swapped;
  logic cleaned;

  always_ff @(posedge clk) begin
    if (reset) begin
      swapped <= 1'b0;
      cleaned <= 1'b0;
    end else begin
      if (swap_we) swapped <= 1'b1;
      if (clean && clean_end) cleaned <= 1'b1;
    end
  end

  always_comb cover (settled && swapped && flush && gold_s3_valid);

  always_comb cover (settled && cleaned && flush && gold_s3_valid);

endmodule
