// The original reduction loop with its arithmetic cut, checked to flush only with stage 2 empty.
module tgl_lll_invariant
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input logic                clk,
    input logic                reset,
    input logic                start,
    input logic [ COUNT_W-1:0] n,
    input logic [   CAP_W-1:0] cap,
    input logic                log_ready,
    input logic                clean_end,
    input logic                clean_overflow,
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

  logic [2:0] loop_state;
  logic       flush;
  logic       s2_valid;
  logic       settled;

  tgl_lll_gold u_gold (
      .clk                 (clk),
      .reset               (reset),
      .start               (start),
      .n                   (n),
      .cap                 (cap),
      .log_ready           (log_ready),
      .clean_end           (clean_end),
      .clean_overflow      (clean_overflow),
      .cut_s5_mu_zero      (mu_zero),
      .cut_s5_range_over   (range_over),
      .cut_s5_singular     (singular),
      .cut_s5_pair_zero    (pair_zero),
      .cut_s5_a2           (a2),
      .cut_s5_c2           (c2),
      .cut_s5_b3           (b3),
      .cut_x2_over         (rotation_over),
      .cut_swap_d_saturates(d_saturates),
      .done                (),
      .status              (),
      .clean               (),
      .mark_error          (),
      .reduce_we           (),
      .reduce_k            (),
      .swap_we             (),
      .swap_k              (),
      .recip_we            (),
      .recip_k             (),
      .log_valid           (),
      .log_k               (),
      .obs_state           (loop_state),
      .obs_s3_valid        (),
      .obs_flush           (flush),
      .obs_s2_valid        (s2_valid)
  );

  tgl_lll_env u_env (
      .clk    (clk),
      .reset  (reset),
      .start  (start),
      .n      (n),
      .cap    (cap),
      .state  (loop_state),
      .settled(settled)
  );

  // A flush needs stage 5 valid, so this holds when issues are an even number of cycles apart.
  always_comb if (settled) assert (!(flush && s2_valid));

endmodule
