// Job order, RE numbering and framing checks of RE ingress, bound into every instance.
module tgl_ingress_re_sva
  import tgl_pkg::*;
#(
    parameter int JOBS_AHEAD = 8,
    parameter int RUN_RES_P = RUN_RES,
    parameter bit ITER_EN = 1'b0,
    parameter int RSC_JOBS = 4,
    parameter int STORE_COUNT_W = $clog2(JOB_DEPTH * WINDOW_RES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    input logic              job_valid,
    input logic              job_advance,
    input logic              job_take,  // RE ingress takes the offered job
    input logic [SLOT_W-1:0] job_slot,
    input job_desc_t         job_desc,

    input logic   re_valid,
    input re_sb_t re_sb,

    input logic                     rsc_valid,
    input logic                     rsc_ready,
    input logic                     rsc_done,
    input logic [       SLOT_W-1:0] rsc_slot,
    input logic [        TAG_W-1:0] rsc_tag,
    input logic [        WIN_W-1:0] rsc_win_base,
    input logic [          WIN_W:0] rsc_count,
    input logic [      LAYER_W-1:0] rsc_layers,
    input mod_e                     rsc_modulation,
    input logic [STORE_COUNT_W-1:0] rsc_store_mark
);

  localparam int PTR_W = $clog2(JOBS_AHEAD);
  localparam int RE_COUNT_W = PRB_W + SYM_W + $clog2(RUN_RES_P);
  localparam int SC_W = $clog2(RUN_RES_P);

  logic reset;

  assign reset = !rst_n || dp_reset;

  // EXPECTED JOBS
  logic [    SLOT_W-1:0] exp_slot  [JOBS_AHEAD];
  logic [     TAG_W-1:0] exp_tag   [JOBS_AHEAD];
  logic [RE_COUNT_W-1:0] exp_count [JOBS_AHEAD];
  logic [   LAYER_W-1:0] exp_layers[JOBS_AHEAD];
  mod_e                  exp_mod   [JOBS_AHEAD];
  logic [       PTR_W:0] jobs_wr;
  logic [       PTR_W:0] jobs_rd;
  logic [       PTR_W:0] jobs_held;
  logic [   PTR_W-1:0]   head;
  logic                  job_enter;
  logic                  offered;  // the job at the pointer was already offered

  // A job is listed when it is first offered, because the REs of its first runs can be admitted
  // before RE ingress advances past it.
  always_ff @(posedge clk) begin
    if (reset) offered <= 1'b0;
    else offered <= job_valid && !job_advance;
  end

  assign job_enter = job_valid && !offered && job_desc.pass != PASS_RESCORE;
  assign jobs_held = jobs_wr - jobs_rd;
  assign head = jobs_rd[PTR_W-1:0];

  always_ff @(posedge clk) begin
    if (job_enter) begin
      exp_slot[jobs_wr[PTR_W-1:0]]  <= job_slot;
      exp_tag[jobs_wr[PTR_W-1:0]]   <= job_desc.tag;
      exp_count[jobs_wr[PTR_W-1:0]] <= RE_COUNT_W'(job_desc.prb_count) * RE_COUNT_W'(RUN_RES_P) *
          RE_COUNT_W'(job_desc.symbols);
      exp_layers[jobs_wr[PTR_W-1:0]] <= job_desc.layers;
      exp_mod[jobs_wr[PTR_W-1:0]] <= job_desc.modulation;
    end
  end

  // ADMITTED RES
  logic [RE_IDX_W-1:0] exp_index;
  logic [    SC_W-1:0] exp_sc;

  always_ff @(posedge clk) begin
    if (reset) begin
      jobs_wr <= '0;
      jobs_rd <= '0;
      exp_index <= '0;
      exp_sc <= '0;
    end else begin
      if (job_enter) jobs_wr <= jobs_wr + 1'b1;
      if (re_valid && re_sb.last_of_job) begin
        jobs_rd <= jobs_rd + 1'b1;
        exp_index <= '0;
        exp_sc <= '0;
      end else if (re_valid) begin
        exp_index <= exp_index + 1'b1;
        exp_sc <= (exp_sc == SC_W'(RUN_RES_P - 1)) ? '0 : exp_sc + 1'b1;
      end
    end
  end

  // ORDER AND NUMBERING
  assert property (@(posedge clk) disable iff (reset) jobs_held <= (PTR_W + 1)'(JOBS_AHEAD))
  else $error("more than %0d jobs taken ahead of their REs", JOBS_AHEAD);

  assert property (@(posedge clk) disable iff (reset) re_valid |-> jobs_held != '0)
  else $error("RE admitted with no job taken");

  assert property (@(posedge clk) disable iff (reset) re_valid |->
      re_sb.slot == exp_slot[head] && re_sb.tag == exp_tag[head])
  else $error("RE of slot %0d admitted out of job order", re_sb.slot);

  assert property (@(posedge clk) disable iff (reset) re_valid |-> re_sb.re_index == exp_index)
  else $error("RE index %0d, expected %0d", re_sb.re_index, exp_index);

  assert property (@(posedge clk) disable iff (reset) re_valid |->
      re_sb.last_of_job == (exp_index == RE_IDX_W'(exp_count[head] - 1'b1)))
  else $error("last_of_job not on the job's last RE");

  assert property (@(posedge clk) disable iff (reset) re_valid |-> re_sb.first_of_run == (exp_sc == '0))
  else $error("first_of_run not every %0d REs", RUN_RES_P);

  assert property (@(posedge clk) disable iff (reset) re_valid |->
      re_sb.layers == exp_layers[head] && re_sb.modulation == exp_mod[head])
  else $error("RE %0d of slot %0d admitted with %0d layers, its job has %0d", re_sb.re_index, re_sb.slot,
              re_sb.layers, exp_layers[head]);

  // JOB HAND-OVER
  localparam int GAP_W = $clog2(RE_CYCLES + 2);

  logic [LAYER_W-1:0] ended_layers;  // layers of the job whose last RE was admitted last
  logic               job_ended;  // the last admitted RE ended its job
  logic [  GAP_W-1:0] since_admit;  // up to RE_CYCLES + 1

  always_ff @(posedge clk) begin
    if (reset) begin
      job_ended <= 1'b0;
      since_admit <= GAP_W'(RE_CYCLES + 1);
    end else if (re_valid) begin
      job_ended <= re_sb.last_of_job;
      since_admit <= GAP_W'(1);
    end else if (since_admit != GAP_W'(RE_CYCLES + 1)) begin
      since_admit <= since_admit + 1'b1;
    end
    if (re_valid && re_sb.last_of_job) ended_layers <= re_sb.layers;
  end

  // COVERAGE
  cover property (@(posedge clk) re_valid && re_sb.last_of_job && jobs_held > (PTR_W + 1)'(1));
  cover property (@(posedge clk) re_valid && job_ended && re_sb.layers != ended_layers);
  cover property (@(posedge clk) re_valid && job_ended && since_admit == GAP_W'(RE_CYCLES) &&
                  re_sb.layers != ended_layers);

  // RESCORE HANDOVER AND STORE HOLD
  // Held rescore ranges leave in handover order. Two ranges meet if they intersect once either is
  // moved by a whole window, which is how the ranges wrap at WINDOW_RES.
  if (ITER_EN) begin : g_iter
    localparam int RSC_PTR_W = $clog2(RSC_JOBS);
    localparam int SPAN_W = WIN_W + 3;

    logic [        WIN_W-1:0] range_first [RSC_JOBS];
    logic [          WIN_W:0] range_count [RSC_JOBS];
    logic [      RSC_PTR_W:0] ranges_wr;
    logic [      RSC_PTR_W:0] ranges_rd;
    logic [      RSC_PTR_W:0] ranges_held;
    logic [     RE_IDX_W-1:0] job_res;  // REs of the offered job
    logic [STORE_COUNT_W-1:0] store_sum;  // store REs of every job taken so far
    logic                     store_meets;

    assign ranges_held = ranges_wr - ranges_rd;
    assign job_res = RE_IDX_W'(job_desc.prb_count) * RE_IDX_W'(job_desc.symbols) * RE_IDX_W'(RUN_RES_P);

    always_comb begin
      store_meets = 1'b0;
      for (int index = 0; index < RSC_JOBS; index++) begin
        logic [RSC_PTR_W-1:0] entry;
        entry = ranges_rd[RSC_PTR_W-1:0] + RSC_PTR_W'(index);
        for (int shift = -1; shift <= 1; shift++) begin
          logic signed [SPAN_W-1:0] job_start;
          logic signed [SPAN_W-1:0] job_end;
          logic signed [SPAN_W-1:0] held_start;
          logic signed [SPAN_W-1:0] held_end;
          job_start = SPAN_W'(job_desc.win_base);
          job_end = job_start + SPAN_W'(job_res);
          held_start = SPAN_W'(range_first[entry]) + SPAN_W'(shift * WINDOW_RES);
          held_end = held_start + SPAN_W'(range_count[entry]);
          if ((RSC_PTR_W + 1)'(index) < ranges_held && job_start < held_end && held_start < job_end) begin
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
        if (rsc_valid) ranges_wr <= ranges_wr + 1'b1;
        if (rsc_done) ranges_rd <= ranges_rd + 1'b1;
        if (job_take && job_desc.pass == PASS_STORE) store_sum <= store_sum + STORE_COUNT_W'(job_res);
      end
      if (rsc_valid) begin
        range_first[ranges_wr[RSC_PTR_W-1:0]] <= job_desc.win_base;
        range_count[ranges_wr[RSC_PTR_W-1:0]] <= (WIN_W + 1)'(job_res);
      end
    end

    assert property (@(posedge clk) disable iff (reset) ranges_held <= (RSC_PTR_W + 1)'(RSC_JOBS))
    else $error("more than %0d rescore jobs held", RSC_JOBS);

    assert property (@(posedge clk) disable iff (reset) rsc_done |-> ranges_held != '0)
    else $error("rescore job ended with none held");

    assert property (@(posedge clk) disable iff (reset)
        job_take && job_desc.pass == PASS_STORE |-> !store_meets)
    else $error("store job at window %0d taken over a held rescore range", job_desc.win_base);

    assert property (@(posedge clk) disable iff (reset) rsc_valid |->
        rsc_ready && ranges_held != (RSC_PTR_W + 1)'(RSC_JOBS))
    else $error("rescore job handed over without room");

    assert property (@(posedge clk) disable iff (reset) rsc_valid |->
        job_valid && job_desc.pass == PASS_RESCORE && job_advance && rsc_slot == job_slot &&
        rsc_tag == job_desc.tag && rsc_win_base == job_desc.win_base && rsc_count == (WIN_W + 1)'(job_res) &&
        rsc_layers == job_desc.layers && rsc_modulation == job_desc.modulation)
    else $error("rescore handover of slot %0d does not match its descriptor", rsc_slot);

    assert property (@(posedge clk) disable iff (reset) rsc_valid |-> rsc_store_mark == store_sum)
    else $error("store mark %0d, expected %0d", rsc_store_mark, store_sum);

    cover property (@(posedge clk) job_take && job_desc.pass == PASS_STORE && ranges_held != '0);
  end

endmodule

bind tgl_ingress_re tgl_ingress_re_sva #(
    .RUN_RES_P(RUN_RES_P),
    .ITER_EN  (ITER_EN),
    .RSC_JOBS (RSC_JOBS)
) u_ingress_re_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_reset      (dp_reset),
    .job_valid     (job.valid),
    .job_advance   (job.advance),
    .job_take      (job_take),
    .job_slot      (job.slot),
    .job_desc      (job.desc),
    .re_valid      (re.valid),
    .re_sb         (re.sb),
    .rsc_valid     (rsc.valid),
    .rsc_ready     (rsc.ready),
    .rsc_done      (rsc.done),
    .rsc_slot      (rsc.slot),
    .rsc_tag       (rsc.tag),
    .rsc_win_base  (rsc.win_base),
    .rsc_count     (rsc.count),
    .rsc_layers    (rsc.layers),
    .rsc_modulation(rsc.modulation),
    .rsc_store_mark(rsc.store_mark)
);
