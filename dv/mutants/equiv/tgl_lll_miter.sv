// Miter of the reduction loop with and without a fault, both out of one reset, with its arithmetic cut.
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

    // CUT RESULTS
    input logic                mu_zero,
    input logic                range_over,
    input logic                singular,
    input logic [SQUARE_W-1:0] a2,
    input logic [SQUARE_W-1:0] c2,
    input logic [SQUARE_W+1:0] b3,
    input logic                saturates
);

  // COPIES
  logic                    gold_done;
  logic                    gate_done;
  lll_status_t             gold_status;
  lll_status_t             gate_status;
  logic                    gold_reduce_we;
  logic                    gate_reduce_we;
  logic        [DIM_W-1:0] gold_reduce_k;
  logic        [DIM_W-1:0] gate_reduce_k;
  logic                    gold_swap_we;
  logic                    gate_swap_we;
  logic        [DIM_W-1:0] gold_swap_k;
  logic        [DIM_W-1:0] gate_swap_k;
  logic                    gold_recip_we;
  logic                    gate_recip_we;
  logic        [DIM_W-1:0] gold_recip_k;
  logic        [DIM_W-1:0] gate_recip_k;
  logic                    gold_log_valid;
  logic                    gate_log_valid;
  logic        [DIM_W-1:0] gold_log_k;
  logic        [DIM_W-1:0] gate_log_k;
  logic        [      1:0] gold_state;
  logic        [      1:0] gate_state;
  logic                    gold_s3_valid;
  logic                    gate_s3_valid;
  logic                    gold_flush;
  logic                    gold_s2_valid;

  tgl_lll_gold u_gold (
      .clk              (clk),
      .reset            (reset),
      .start            (start),
      .n                (n),
      .cap              (cap),
      .log_ready        (log_ready),
      .cut_s5_mu_zero   (mu_zero),
      .cut_s5_range_over(range_over),
      .cut_s5_singular  (singular),
      .cut_s5_a2        (a2),
      .cut_s5_c2        (c2),
      .cut_s5_b3        (b3),
      .cut_x2_saturates (saturates),
      .done             (gold_done),
      .status           (gold_status),
      .reduce_we        (gold_reduce_we),
      .reduce_k         (gold_reduce_k),
      .swap_we          (gold_swap_we),
      .swap_k           (gold_swap_k),
      .recip_we         (gold_recip_we),
      .recip_k          (gold_recip_k),
      .log_valid        (gold_log_valid),
      .log_k            (gold_log_k),
      .obs_state        (gold_state),
      .obs_s3_valid     (gold_s3_valid),
      .obs_flush        (gold_flush),
      .obs_s2_valid     (gold_s2_valid)
  );

  tgl_lll_gate u_gate (
      .clk              (clk),
      .reset            (reset),
      .start            (start),
      .n                (n),
      .cap              (cap),
      .log_ready        (log_ready),
      .cut_s5_mu_zero   (mu_zero),
      .cut_s5_range_over(range_over),
      .cut_s5_singular  (singular),
      .cut_s5_a2        (a2),
      .cut_s5_c2        (c2),
      .cut_s5_b3        (b3),
      .cut_x2_saturates (saturates),
      .done             (gate_done),
      .status           (gate_status),
      .reduce_we        (gate_reduce_we),
      .reduce_k         (gate_reduce_k),
      .swap_we          (gate_swap_we),
      .swap_k           (gate_swap_k),
      .recip_we         (gate_recip_we),
      .recip_k          (gate_recip_k),
      .log_valid        (gate_log_valid),
      .log_k            (gate_log_k),
      .obs_state        (gate_state),
      .obs_s3_valid     (gate_s3_valid),
      .obs_flush        (),
      .obs_s2_valid     ()
  );

  logic settled;

  tgl_lll_env u_env (
      .clk    (clk),
      .reset  (reset),
      .start  (start),
      .n      (n),
      .cap    (cap),
      .state  (gold_state),
      .settled(settled)
  );

  // INVARIANT
  // The invariant task proves this on the original copy under the same assumptions.
  always_comb if (settled) assume (!(gold_flush && gold_s2_valid));

  // OUTPUTS
  // The data outputs are cut away. Their registers take the same inputs in both copies and are
  // steered by control that the check below proves equal.
  logic outputs_equal;

  always_comb begin
    outputs_equal = gold_done == gate_done && gold_status == gate_status &&
        gold_reduce_we == gate_reduce_we && gold_swap_we == gate_swap_we &&
        gold_recip_we == gate_recip_we && gold_log_valid == gate_log_valid;
    if (gold_reduce_we && gold_reduce_k != gate_reduce_k) outputs_equal = 1'b0;
    if (gold_swap_we && gold_swap_k != gate_swap_k) outputs_equal = 1'b0;
    if (gold_recip_we && gold_recip_k != gate_recip_k) outputs_equal = 1'b0;
    if (gold_log_valid && gold_log_k != gate_log_k) outputs_equal = 1'b0;
  end

  // The faulty valid bit may differ only in the second cycle of a reset, where nothing reads it.
  always_comb if (settled) assert (outputs_equal && (reset || gold_s3_valid == gate_s3_valid));

  // REACH
  // After a swap, an iteration flushes the loop while stage 3 holds the next one.
  logic swapped;

  always_ff @(posedge clk) begin
    if (reset) swapped <= 1'b0;
    else if (gold_swap_we) swapped <= 1'b1;
  end

  always_comb cover (settled && swapped && gold_flush && gold_s3_valid);

endmodule
