// Formal harness of RE ingress with a free RE stream, an abstract job queue and free context answers.
module tgl_ingress_re_formal
  import tgl_pkg::*;
#(
    parameter int RE_CREDITS_P = 4,
    parameter int RUN_RES_P = 4,
    parameter int LOAD_LEAD_P = 4,
    parameter int NUM_PRB = 4,
    parameter int MAX_PRB_COUNT = 2,
    parameter int MAX_JOB_SYMBOLS = 2,
    parameter int JOBS_AHEAD = 4,  // jobs listed ahead of their REs
    parameter int FIFO_DEPTH = (RUN_RES_P > 4) ? 4 : 2,  // below RUN_RES_P
    parameter int RUN_DEPTH = 2,
    parameter int RESET_CYCLES = 2,
    parameter int RSC_JOBS = 2,
    parameter bit ITER_EN = 1'b0,
    parameter int CHECKS = 0,  // 0 job order and RE numbering, 1 lanes, pacing and credits, 2 store hold
    parameter bit INDUCTION = 1'b1  // the order invariants, which the cover and bmc tasks leave out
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
    input logic              credit_give,
    input logic              rsc_ready,
    input logic              rsc_done
);

  localparam int RE_COUNT_W = $clog2(MAX_PRB_COUNT * RUN_RES_P * MAX_JOB_SYMBOLS + 1);
  localparam int AHEAD_W = $clog2(JOBS_AHEAD);
  localparam int CREDIT_W = $clog2(RE_CREDITS_P + 1);
  localparam int GAP_W = $clog2(RE_CYCLES + 1);
  localparam int PHASE_W = $clog2(RESET_CYCLES + 1);
  localparam bit ORDER_CHECKS = CHECKS == 0;
  localparam bit PACE_CHECKS = CHECKS == 1;
  localparam bit ITER_CHECKS = ITER_EN && CHECKS == 2;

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

  logic                 s_re_tready;
  logic                 re_in;
  logic                 early_last;
  logic                 late_last;
  logic [JOB_SEQ_W-1:0] job_seq;
  wait_e                waiting;
  logic [SLOT_W-1:0]    job_slot;

  assign job.valid = job_valid;
  assign job.desc = job_desc;
  assign job.slot = job_slot;
  assign ctx.state = ctx_state;
  assign ctx.owner = ctx_owner;
  assign credit.give = credit_give;
  assign rsc.ready = rsc_ready;
  assign rsc.done = rsc_done;

  tgl_ingress_re #(
      .RE_CREDITS_P(RE_CREDITS_P),
      .RUN_RES_P   (RUN_RES_P),
      .LOAD_LEAD_P (LOAD_LEAD_P),
      .FIFO_DEPTH  (FIFO_DEPTH),
      .RUN_DEPTH   (RUN_DEPTH),
      .ITER_EN     (ITER_EN),
      .RSC_JOBS    (RSC_JOBS)
  ) u_ingress (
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
  logic [LAYER_W-1:0]    exp_layers[JOBS_AHEAD];
  mod_e                  exp_mod   [JOBS_AHEAD];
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
          job_count = job_count + RE_COUNT_W'(RUN_RES_P);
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
      exp_layers[jobs_wr[AHEAD_W-1:0]] <= job_desc.layers;
      exp_mod[jobs_wr[AHEAD_W-1:0]] <= job_desc.modulation;
    end
  end

  // ADMITTED RES
  logic [RE_IDX_W-1:0] exp_index;
  logic [$clog2(RUN_RES_P)-1:0] exp_sc;  // RE within its run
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
        exp_sc <= (exp_sc == $clog2(RUN_RES_P)'(RUN_RES_P - 1)) ? '0 : exp_sc + 1'b1;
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

  // JOB HAND-OVER
  logic [LAYER_W-1:0] ended_layers;  // layers of the job whose last RE was admitted last
  logic               ended_any;
  logic               job_ended;  // the last admitted RE ended its job
  logic [  GAP_W-1:0] since_admit;  // up to RE_CYCLES + 1

  always_ff @(posedge clk) begin
    if (reset) begin
      ended_any <= 1'b0;
      job_ended <= 1'b0;
      since_admit <= GAP_W'(RE_CYCLES + 1);
    end else begin
      if (re.valid) begin
        job_ended <= re.sb.last_of_job;
        since_admit <= GAP_W'(1);
      end else if (since_admit != GAP_W'(RE_CYCLES + 1)) begin
        since_admit <= since_admit + 1'b1;
      end
      if (re.valid && re.sb.last_of_job) ended_any <= 1'b1;
    end
    if (re.valid && re.sb.last_of_job) ended_layers <= re.sb.layers;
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
      assert (re.sb.layers == exp_layers[head]);
      assert (re.sb.modulation == exp_mod[head]);
    end
  end

  // ORDER INVARIANTS
  // Induction needs every place between the job port and admission tied to its reference job,
  // which tgl_ingress_links walks in RE order.
  if (ORDER_CHECKS && INDUCTION) begin : g_order_links
    localparam int RUNS_MAX = MAX_PRB_COUNT * MAX_JOB_SYMBOLS;

    tgl_ingress_links #(
        .RUN_RES_P      (RUN_RES_P),
        .MAX_PRB_COUNT  (MAX_PRB_COUNT),
        .MAX_JOB_SYMBOLS(MAX_JOB_SYMBOLS),
        .JOBS_AHEAD     (JOBS_AHEAD),
        .FIFO_DEPTH     (FIFO_DEPTH),
        .RUN_DEPTH      (RUN_DEPTH)
    ) u_links (
        .clk        (clk),
        .checking   (checking),
        .offer_q    (offer_q),
        .job_desc   (job_desc),
        .job_slot   (job_slot),
        .job_count  (job_count),
        .re_valid   (re.valid),
        .re_sb      (re.sb),
        .exp_slot   (exp_slot),
        .exp_tag    (exp_tag),
        .exp_count  (exp_count),
        .exp_layers (exp_layers),
        .exp_mod    (exp_mod),
        .jobs_first (jobs_rd),
        .jobs_wr    (jobs_wr),
        .admit_job  (jobs_rd),
        .admit_index(exp_index)
    );

    // Reference jobs
    always_comb begin
      if (checking) begin
        for (int offset = 0; offset < JOBS_AHEAD; offset++) begin
          logic [AHEAD_W-1:0] entry;
          entry = jobs_rd[AHEAD_W-1:0] + AHEAD_W'(offset);
          if ((AHEAD_W + 1)'(offset) < jobs_held) begin
            assert (exp_count[entry] != '0 && exp_count[entry] % RE_COUNT_W'(RUN_RES_P) == '0);
            assert (exp_count[entry] <= RE_COUNT_W'(RUNS_MAX * RUN_RES_P));
          end
        end
      end
    end
  end

  // LANES, PACING AND CREDITS
  always_comb begin
    if (PACE_CHECKS && checking) begin
      assert (outstanding <= CREDIT_W'(RE_CREDITS_P));
    end
    if (PACE_CHECKS && checking && re.valid) begin
      assert (re.sb.first_of_run == (exp_sc == '0));
      assert (re.sb.lane == exp_lane);
      assert (!re.sb.first_of_run || !re.sb.lane);
      assert (gap == GAP_W'(RE_CYCLES));
      assert (outstanding != CREDIT_W'(RE_CREDITS_P));
      assert (!re.sb.erasure || re.sb.error);
    end
  end

  // RESCORE HANDOVER AND STORE HOLD
  // Held rescore ranges are kept in handover order and leave in that order on rsc_done. A store
  // job must not be taken while its window range meets a held one, and ranges wrap at WINDOW_RES.
  localparam int RSC_PTR_W = $clog2(RSC_JOBS);
  localparam int MAX_RES = MAX_PRB_COUNT * RUN_RES_P * MAX_JOB_SYMBOLS;
  localparam int STORE_COUNT_W = $clog2(JOB_DEPTH * WINDOW_RES) + 1;

  logic [       WIN_W-1:0] range_first [RSC_JOBS];
  logic [  RE_COUNT_W-1:0] range_count [RSC_JOBS];
  logic [     RSC_PTR_W:0] ranges_wr;
  logic [     RSC_PTR_W:0] ranges_rd;
  logic [     RSC_PTR_W:0] ranges_held;
  logic [STORE_COUNT_W-1:0] store_sum;  // store REs of every job taken so far
  logic                    store_take;
  logic                    store_meets;
  logic                    store_wraps;

  assign ranges_held = ranges_wr - ranges_rd;
  assign store_wraps = (WIN_W + 1)'(job_desc.win_base) + (WIN_W + 1)'(job_count) > (WIN_W + 1)'(WINDOW_RES);
  assign store_take = ITER_EN && u_ingress.job_take && job_desc.pass == PASS_STORE;

  // Every address of the job is tried against every held range.
  always_comb begin
    store_meets = 1'b0;
    for (int index = 0; index < RSC_JOBS; index++) begin
      logic [RSC_PTR_W-1:0] entry;
      entry = ranges_rd[RSC_PTR_W-1:0] + RSC_PTR_W'(index);
      for (int offset = 0; offset < MAX_RES; offset++) begin
        logic [WIN_W-1:0] address;
        logic [WIN_W-1:0] into;
        address = job_desc.win_base + WIN_W'(offset);
        into = address - range_first[entry];
        if ((RSC_PTR_W + 1)'(index) < ranges_held && RE_COUNT_W'(offset) < job_count
            && into < WIN_W'(range_count[entry])) begin
          store_meets = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      ranges_wr <= '0;
      ranges_rd <= '0;
      store_sum <= '0;
    end else begin
      if (rsc.valid) ranges_wr <= ranges_wr + 1'b1;
      if (rsc_done) ranges_rd <= ranges_rd + 1'b1;
      if (store_take) store_sum <= store_sum + STORE_COUNT_W'(job_count);
    end
    if (rsc.valid) begin
      range_first[ranges_wr[RSC_PTR_W-1:0]] <= job_desc.win_base;
      range_count[ranges_wr[RSC_PTR_W-1:0]] <= job_count;
    end
  end

  // The iterative pass ends only a job it holds.
  always_comb begin
    if (rsc_done) assume (ranges_held != '0 && !reset);
  end

  // Induction needs the held ranges, the RE count and the overlap flag of RE ingress tied to the
  // reference. The flag was taken a cycle earlier, when at least the ranges held now were held.
  if (ITER_CHECKS) begin : g_iter_links
    logic [RSC_PTR_W-1:0] slot_ahead [RSC_JOBS];

    for (genvar slot = 0; slot < RSC_JOBS; slot++) begin : g_slot
      assign slot_ahead[slot] = RSC_PTR_W'(slot) - ranges_rd[RSC_PTR_W-1:0];
    end

    always_comb begin
      if (checking) begin
        assert (u_ingress.u_rsc.g_iter.range_wr == ranges_wr[RSC_PTR_W-1:0]);
        assert (u_ingress.u_rsc.g_iter.range_rd == ranges_rd[RSC_PTR_W-1:0]);
        assert (u_ingress.u_rsc.g_iter.range_count == ranges_held);
        assert (u_ingress.u_rsc.g_iter.store_total == store_sum);
        for (int slot = 0; slot < RSC_JOBS; slot++) begin
          if ((RSC_PTR_W + 1)'(slot_ahead[slot]) < ranges_held) begin
            assert (u_ingress.u_rsc.g_iter.ranges[slot].first == range_first[slot]);
            assert (u_ingress.u_rsc.g_iter.ranges[slot].count == (WIN_W + 1)'(range_count[slot]));
          end
        end
        if (u_ingress.u_rsc.g_iter.count_valid) begin
          assert (offer_q && u_ingress.u_rsc.g_iter.count_q == RE_IDX_W'(job_count));
        end
        if (u_ingress.u_rsc.g_iter.check_valid) begin
          assert (u_ingress.u_rsc.g_iter.count_valid);
          assert (!store_meets || u_ingress.u_rsc.g_iter.overlap_q);
        end
      end
    end
  end

  always_comb begin
    if (ITER_CHECKS && checking) begin
      assert (ranges_held <= (RSC_PTR_W + 1)'(RSC_JOBS));
      assert (!(store_take && store_meets));
    end
    if (ITER_CHECKS && checking && rsc.valid) begin
      assert (rsc_ready && ranges_held != (RSC_PTR_W + 1)'(RSC_JOBS));
      assert (job_valid && job_desc.pass == PASS_RESCORE && job.advance);
      assert (rsc.slot == job_slot && rsc.tag == job_desc.tag && rsc.win_base == job_desc.win_base);
      assert (rsc.count == (WIN_W + 1)'(job_count));
      assert (rsc.layers == job_desc.layers && rsc.modulation == job_desc.modulation);
      assert (rsc.store_mark == store_sum);
    end
    if (!ITER_EN && PACE_CHECKS && checking) begin
      assert (!rsc.valid);
    end
  end

  // COVERS
  always_comb begin
    if (ITER_CHECKS && checking) begin
      cover (rsc.valid && ranges_held == (RSC_PTR_W + 1)'(RSC_JOBS - 1));
      cover (store_take && ranges_held != '0);
      cover (job_valid && job_desc.pass == PASS_STORE && store_meets && rsc_done);
      cover (job_valid && job_desc.pass == PASS_STORE && store_meets && store_wraps);
    end
    if (ORDER_CHECKS && checking) begin
      cover (re.valid && re.sb.last_of_job);
      cover (re.valid && re.sb.erasure && re.sb.re_index != '0);
      cover (re.valid && job_ended && since_admit == GAP_W'(RE_CYCLES) && re.sb.layers != ended_layers);
      cover (re.valid && re.sb.last_of_job && ended_any && re.sb.layers != ended_layers);
    end
    if (PACE_CHECKS && checking) begin
      cover (re.valid && re.sb.erasure);
      cover (re.valid && re.sb.lane && re.sb.last_of_job);
      cover (outstanding == CREDIT_W'(RE_CREDITS_P));
      cover (late_last);
    end
  end

endmodule
