// Formal harness of RE ingress with a free RE stream, an abstract job queue and free context answers.
module tgl_ingress_re_formal
  import tgl_pkg::*;
#(
    parameter int NUM_PRB = 4,
    parameter int MAX_PRB_COUNT = 2,
    parameter int MAX_JOB_SYMBOLS = 2,
    parameter int JOBS_AHEAD = 4,  // jobs listed ahead of their REs
    parameter int FIFO_DEPTH = (RUN_RES > 4) ? 4 : 2,  // below RUN_RES
    parameter int RUN_DEPTH = 2,
    parameter int RESET_CYCLES = 2,
    parameter bit ORDER_CHECKS = 1'b1  // job order and RE numbering, else lanes, pacing and credits
) (
    input logic              clk,
    input logic              rst_n,
    input logic              soft_reset,
    input logic              restart,
    input logic              s_re_tvalid,
    input logic              s_re_tlast,
    input logic              job_valid,
    input job_desc_t         job_desc,
    input ctx_state_e        ctx_state,
    input logic [SLOT_W-1:0] ctx_owner,
    input logic              credit_give
);

  localparam int RE_COUNT_W = $clog2(MAX_PRB_COUNT * RUN_RES * MAX_JOB_SYMBOLS + 1);
  localparam int AHEAD_W = $clog2(JOBS_AHEAD);
  localparam int CREDIT_W = $clog2(RE_CREDITS + 1);
  localparam int GAP_W = $clog2(RE_CYCLES + 1);
  localparam int PHASE_W = $clog2(RESET_CYCLES + 1);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // SOFT RESET SEQUENCE
  typedef enum logic [1:0] {
    PHASE_RUN,
    PHASE_RESET,
    PHASE_FLUSH
  } phase_e;

  phase_e               phase;
  logic   [PHASE_W-1:0] reset_count;
  logic                 dp_reset;
  logic                 flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_RUN;
      reset_count <= '0;
    end else begin
      case (phase)
        PHASE_RUN: begin
          if (soft_reset) phase <= PHASE_RESET;
          reset_count <= '0;
        end
        PHASE_RESET: begin
          reset_count <= reset_count + 1'b1;
          if (reset_count == PHASE_W'(RESET_CYCLES - 1)) phase <= PHASE_FLUSH;
        end
        default: if (restart) phase <= PHASE_RUN;
      endcase
    end
  end

  assign dp_reset = phase == PHASE_RESET;
  assign flush = phase == PHASE_FLUSH;

  logic reset;
  logic checking;

  assign reset = !rst_n || dp_reset;
  assign checking = started && !reset;

  // DUT
  tgl_job_if    job ();
  tgl_ctx_re_if ctx ();
  tgl_re_if     re ();
  tgl_credit_if credit ();
  tgl_rsc_if    rsc ();

  logic              s_re_tready;
  logic              re_in;
  logic              early_last;
  logic              late_last;
  logic [SLOT_W:0]   job_seq;
  wait_e             waiting;
  logic [SLOT_W-1:0] job_slot;

  assign job.valid = job_valid;
  assign job.desc = job_desc;
  assign job.slot = job_slot;
  assign ctx.state = ctx_state;
  assign ctx.owner = ctx_owner;
  assign credit.give = credit_give;
  assign rsc.ready = 1'b0;
  assign rsc.done = 1'b0;

  tgl_ingress_re #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .RUN_DEPTH (RUN_DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_reset   (dp_reset),
      .flush      (flush),
      .s_re_tvalid(s_re_tvalid),
      .s_re_tready(s_re_tready),
      .s_re_tdata ('0),
      .s_re_tlast (s_re_tlast),
      .job        (job),
      .ctx        (ctx),
      .re         (re),
      .credit     (credit),
      .rsc        (rsc),
      .re_in      (re_in),
      .early_last (early_last),
      .late_last  (late_last),
      .job_seq    (job_seq),
      .waiting    (waiting)
  );

  // JOB SOURCE
  // Jobs come from a queue in slot order, and a job stays offered unchanged until it is taken.
  logic      offer_q;
  job_desc_t desc_q;

  always_ff @(posedge clk) begin
    if (reset) begin
      job_slot <= '0;
      offer_q <= 1'b0;
    end else begin
      offer_q <= job_valid && !job.advance;
      if (job_valid && job.advance) job_slot <= job_slot + 1'b1;
    end
    desc_q <= job_desc;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (offer_q) assume (job_valid && job_desc == desc_q);
    if (job_valid) begin
      assume (job_desc.prb_count != '0 && job_desc.prb_count <= PRB_W'(MAX_PRB_COUNT));
      assume (job_desc.first_prb + job_desc.prb_count <= PRB_W'(NUM_PRB));
      assume (job_desc.symbols != '0 && job_desc.symbols <= SYM_W'(MAX_JOB_SYMBOLS));
      assume (job_desc.pass != PASS_RSVD);
    end
  end

  // EXPECTED JOBS
  // A job is listed when it is first offered, because the REs of its first runs can be admitted
  // before RE ingress advances past it. Rescore jobs are skipped.
  logic [SLOT_W-1:0]     exp_slot  [JOBS_AHEAD];
  logic [TAG_W-1:0]      exp_tag   [JOBS_AHEAD];
  logic [RE_COUNT_W-1:0] exp_count [JOBS_AHEAD];
  logic [AHEAD_W:0]      jobs_wr;
  logic [AHEAD_W:0]      jobs_rd;
  logic [AHEAD_W:0]      jobs_held;
  logic                  job_enter;
  logic [RE_COUNT_W-1:0] job_count;

  // RE count of the offered job, summed per symbol and PRB because a multiplier slows the solver.
  always_comb begin
    job_count = '0;
    for (int symbol = 0; symbol < MAX_JOB_SYMBOLS; symbol++) begin
      for (int prb = 0; prb < MAX_PRB_COUNT; prb++) begin
        if (SYM_W'(symbol) < job_desc.symbols && PRB_W'(prb) < job_desc.prb_count) begin
          job_count = job_count + RE_COUNT_W'(RUN_RES);
        end
      end
    end
  end

  assign job_enter = job_valid && !offer_q && job_desc.pass != PASS_RESCORE;
  assign jobs_held = jobs_wr - jobs_rd;

  always_ff @(posedge clk) begin
    if (job_enter) begin
      exp_slot[jobs_wr[AHEAD_W-1:0]] <= job_slot;
      exp_tag[jobs_wr[AHEAD_W-1:0]] <= job_desc.tag;
      exp_count[jobs_wr[AHEAD_W-1:0]] <= job_count;
    end
  end

  // ADMITTED RES
  logic [RE_IDX_W-1:0] exp_index;
  logic [$clog2(RUN_RES)-1:0] exp_sc;  // RE within its run
  logic                exp_lane;
  logic [CREDIT_W-1:0] outstanding;
  logic [   GAP_W-1:0] gap;
  logic [AHEAD_W-1:0]  head;

  assign head = jobs_rd[AHEAD_W-1:0];

  always_ff @(posedge clk) begin
    if (reset) begin
      jobs_wr <= '0;
      jobs_rd <= '0;
      exp_index <= '0;
      exp_sc <= '0;
      exp_lane <= 1'b0;
      outstanding <= '0;
      gap <= GAP_W'(RE_CYCLES);
    end else begin
      if (job_enter) jobs_wr <= jobs_wr + 1'b1;
      if (re.valid) begin
        exp_lane <= !exp_lane;
        exp_sc <= (exp_sc == $clog2(RUN_RES)'(RUN_RES - 1)) ? '0 : exp_sc + 1'b1;
        gap <= GAP_W'(1);
        if (re.sb.last_of_job) begin
          jobs_rd <= jobs_rd + 1'b1;
          exp_index <= '0;
          exp_sc <= '0;
        end else begin
          exp_index <= exp_index + 1'b1;
        end
      end else if (gap != GAP_W'(RE_CYCLES)) begin
        gap <= gap + 1'b1;
      end
      outstanding <= outstanding + CREDIT_W'(re.valid) - CREDIT_W'(credit_give);
    end
  end

  // Egress returns a credit only for an RE it holds.
  always_comb begin
    if (credit_give) assume (outstanding != '0 && !reset);
  end

  // JOB ORDER AND RE NUMBERING
  always_comb begin
    if (ORDER_CHECKS && checking) begin
      assert (jobs_held <= (AHEAD_W + 1)'(JOBS_AHEAD));
    end
    if (ORDER_CHECKS && checking && re.valid) begin
      assert (jobs_held != '0);
      assert (re.sb.slot == exp_slot[head]);
      assert (re.sb.tag == exp_tag[head]);
      assert (re.sb.re_index == exp_index);
      assert (re.sb.last_of_job == (exp_index == RE_IDX_W'(exp_count[head] - 1'b1)));
    end
  end

  // LANES, PACING AND CREDITS
  always_comb begin
    if (!ORDER_CHECKS && checking) begin
      assert (outstanding <= CREDIT_W'(RE_CREDITS));
    end
    if (!ORDER_CHECKS && checking && re.valid) begin
      assert (re.sb.first_of_run == (exp_sc == '0));
      assert (re.sb.lane == exp_lane);
      assert (!re.sb.first_of_run || !re.sb.lane);
      assert (gap == GAP_W'(RE_CYCLES));
      assert (outstanding != CREDIT_W'(RE_CREDITS));
      assert (!re.sb.erasure || re.sb.error);
    end
  end

  // COVERS
  always_comb begin
    if (ORDER_CHECKS && checking) begin
      cover (re.valid && re.sb.last_of_job);
      cover (re.valid && re.sb.erasure && re.sb.re_index != '0);
    end
    if (!ORDER_CHECKS && checking) begin
      cover (re.valid && re.sb.erasure);
      cover (re.valid && re.sb.lane && re.sb.last_of_job);
      cover (outstanding == CREDIT_W'(RE_CREDITS));
      cover (late_last);
    end
  end

endmodule
