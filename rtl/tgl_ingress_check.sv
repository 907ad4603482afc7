// Protocol and pacing checks of the ingress unit, bound into every instance.
module tgl_ingress_check
  import tgl_pkg::*;
#(
    parameter int NUM_PRB_P    = NUM_PRB,
    parameter int RE_CREDITS_P = RE_CREDITS,
    parameter int RUN_DEPTH    = 4,
    parameter bit ITER_EN      = 1'b0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              dp_reset,
    input logic                                              flush,
    input logic                                              s_re_tvalid,
    input logic                                              s_re_tready,
    input logic       [            AXIS_W-1:0]               s_re_tdata,
    input logic                                              s_re_tlast,
    input logic                                              s_ch_tvalid,
    input logic                                              s_ch_tready,
    input logic       [            AXIS_W-1:0]               s_ch_tdata,
    input logic                                              s_ch_tlast,
    input logic                                              s_apr_tvalid,
    input logic                                              s_apr_tready,
    input logic       [            AXIS_W-1:0]               s_apr_tdata,
    input logic                                              s_apr_tlast,
    input logic                                              drain_req,
    input logic                                              apr_req_valid,
    input logic                                              apr_req_ready,
    input logic                                              apr_rsp_valid,
    input logic                                              apr_rsp_ready,
    input logic       [MAX_LAYERS*8*APR_W+1:0]               apr_rsp,
    input logic                                              rsc_valid,
    input logic                                              rsc_ready,
    input logic                                              apr_waiting,
    input logic                                              apr_job_end,
    input logic       [         JOB_SEQ_W-1:0]               apr_done,
    input logic                                              re_valid,
    input re_sb_t                                            re_sb,
    input logic                                              ctx_re_bank,
    input logic       [             PRB_W-1:0]               ctx_re_prb,
    input ctx_state_e                                        ctx_re_state,
    input logic       [            SLOT_W-1:0]               ctx_re_owner,
    input logic                                              ctx_re_trigger,
    input logic                                              ctx_re_entry,
    input logic                                              credit_give,
    input logic                                              ctx_ch_is_free,
    input logic                                              ctx_ch_claim,
    input logic       [             PRB_W-1:0]               ctx_ch_prb,
    input logic                                              mat_valid,
    input logic                                              mat_ready,
    input logic                                              mat_last,
    input logic       [                   3:0]               mat_row_index,
    input mat_hdr_t                                          mat_hdr,
    input logic       [        MAX_LAYERS-1:0][2*DATA_W-1:0] mat_row,
    input logic       [   $clog2(RUN_DEPTH):0]               re_run_wr,
    input logic       [   $clog2(RUN_DEPTH):0]               re_run_pend,
    input logic       [   $clog2(RUN_DEPTH):0]               re_run_bind,
    input logic                                              ch_row_fire,
    input logic                                              ch_out_busy,
    input logic                                              ch_out_buf,
    input logic       [                   4:0]               ch_out_row,
    input logic                                              ch_write_buf,
    input logic       [                   3:0]               ch_rx_row
);

  localparam int CREDIT_W = $clog2(RE_CREDITS_P + 1) + 1;
  localparam int RUN_PTR_W = $clog2(RUN_DEPTH) + 1;

  logic in_reset;

  assign in_reset = !rst_n || dp_reset;

  // RESET READY
  assert property (@(posedge clk) in_reset |-> !s_re_tready)
  else $error("s_re_tready high in reset");

  assert property (@(posedge clk) in_reset |-> !s_ch_tready)
  else $error("s_ch_tready high in reset");

  assert property (@(posedge clk) in_reset |-> !s_apr_tready)
  else $error("s_apr_tready high in reset");

  assert property (@(posedge clk) ITER_EN || !s_apr_tready)
  else $error("s_apr_tready high in a build without the iterative pass");

  // A PRIORI SIDE
  assert property (@(posedge clk) disable iff (in_reset) drain_req && !flush |-> !s_apr_tready)
  else $error("s_apr took a beat while draining");

  assert property (@(posedge clk) disable iff (in_reset) ITER_EN && flush && !drain_req |-> s_apr_tready)
  else $error("s_apr not flushed");

  assert property (@(posedge clk) disable iff (in_reset) apr_req_valid |-> apr_req_ready)
  else $error("a priori request refused, the read-ahead passed the request queue");

  assert property (@(posedge clk) disable iff (in_reset)
      apr_rsp_valid && !apr_rsp_ready |=> apr_rsp_valid && $stable(
      apr_rsp
  ))
  else $error("a priori response withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (in_reset) rsc_valid |-> rsc_ready)
  else $error("rescore job handed over without room");

  assert property (@(posedge clk) disable iff (in_reset) !ITER_EN |-> !rsc_valid && !apr_rsp_valid)
  else $error("rescore activity in a build without the iterative pass");

  // STATUS finds the oldest open rescore job by the count of those the a priori side has ended, so the
  // side must end only jobs that were handed over, and wait only while one of them is open.
  logic [JOB_SEQ_W-1:0] rescore_handed;

  always_ff @(posedge clk) begin
    if (in_reset) rescore_handed <= '0;
    else if (rsc_valid && rsc_ready) rescore_handed <= rescore_handed + 1'b1;
  end

  assert property (@(posedge clk) disable iff (in_reset) apr_job_end |-> apr_done != rescore_handed)
  else $error("a priori side ended a rescore job that was not handed over");

  assert property (@(posedge clk) disable iff (in_reset) apr_waiting |-> apr_done != rescore_handed)
  else $error("a priori side waits with no rescore job open");

  // SOURCE RULES
  // Beats are compared with === so that entries a source leaves unknown still count as held. A source
  // may withdraw or change its beat only in the cycle in which rst_n falls at the port. This unit's
  // reset register follows the port a cycle later, so such a beat fails unless the unit is in reset in
  // the next cycle.
  logic            re_held;
  logic            ch_held;
  logic            apr_held;
  logic [AXIS_W:0] re_beat_q;
  logic [AXIS_W:0] ch_beat_q;
  logic [AXIS_W:0] apr_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_held  <= 1'b0;
      ch_held  <= 1'b0;
      apr_held <= 1'b0;
    end else begin
      re_held  <= s_re_tvalid && !s_re_tready;
      ch_held  <= s_ch_tvalid && !s_ch_tready;
      apr_held <= s_apr_tvalid && !s_apr_tready;
    end
    re_beat_q  <= {s_re_tlast, s_re_tdata};
    ch_beat_q  <= {s_ch_tlast, s_ch_tdata};
    apr_beat_q <= {s_apr_tlast, s_apr_tdata};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      re_held && !(s_re_tvalid && {s_re_tlast, s_re_tdata} === re_beat_q) |=> !rst_n)
  else $error("s_re beat withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      ch_held && !(s_ch_tvalid && {s_ch_tlast, s_ch_tdata} === ch_beat_q) |=> !rst_n)
  else $error("s_ch beat withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      apr_held && !(s_apr_tvalid && {s_apr_tlast, s_apr_tdata} === apr_beat_q) |=> !rst_n)
  else $error("s_apr beat withdrawn or changed before it was taken");

  // RE PACING AND LANES
  logic expected_lane;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      expected_lane <= 1'b0;
    end else if (re_valid) begin
      expected_lane <= !expected_lane;
    end
  end

  assert property (@(posedge clk) disable iff (in_reset) re_valid |=> !re_valid [* (RE_CYCLES - 1)])
  else $error("REs closer than %0d cycles", RE_CYCLES);

  assert property (@(posedge clk) disable iff (in_reset) re_valid |-> re_sb.lane == expected_lane)
  else $error("lane %0d out of turn", re_sb.lane);

  assert property (@(posedge clk) disable iff (in_reset) re_valid && re_sb.first_of_run |-> !re_sb.lane)
  else $error("run starts on lane 1");

  assert property (@(posedge clk) disable iff (in_reset) re_valid |-> !$isunknown(re_sb))
  else $error("unknown RE sideband");

  assert property (@(posedge clk) disable iff (in_reset) re_valid && re_sb.erasure |-> re_sb.error)
  else $error("erasure without error");

  // RUN TRIGGERS
  // The last trigger is kept until the first RE of its run is admitted, with the context state
  // and owner seen on the query port in the trigger cycle.
  logic                     trigger_held;
  logic                     trigger_bank;
  logic        [ PRB_W-1:0] trigger_prb;
  logic                     trigger_entry;
  logic        [SLOT_W-1:0] trigger_owner;
  ctx_state_e               trigger_state;
  int unsigned              trigger_age;
  logic                     run_start;

  assign run_start = re_valid && re_sb.first_of_run;

  always_ff @(posedge clk) begin
    if (in_reset) begin
      trigger_held <= 1'b0;
      trigger_age  <= 0;
    end else begin
      if (ctx_re_trigger) begin
        trigger_held  <= 1'b1;
        trigger_bank  <= ctx_re_bank;
        trigger_prb   <= ctx_re_prb;
        trigger_entry <= ctx_re_entry;
        trigger_owner <= ctx_re_owner;
        trigger_state <= ctx_re_state;
        trigger_age   <= 1;
      end else begin
        if (run_start) trigger_held <= 1'b0;
        trigger_age <= trigger_age + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (in_reset) ctx_re_trigger |-> ctx_re_state == CTX_READY)
  else $error("trigger of a context that is not READY");

  assert property (@(posedge clk) disable iff (in_reset) ctx_re_trigger |-> !trigger_held || run_start)
  else $error("trigger before the previous run started");

  assert property (@(posedge clk) disable iff (in_reset) run_start |-> trigger_held)
  else $error("run admitted without a trigger");

  assert property (@(posedge clk) disable iff (in_reset) run_start && trigger_held |->
      trigger_bank == re_sb.bank && trigger_prb == re_sb.prb && trigger_entry == re_sb.entry)
  else $error("run admitted with another run's trigger");

  assert property (@(posedge clk) disable iff (in_reset) run_start && trigger_held |->
      trigger_state == CTX_READY && trigger_owner == re_sb.slot)
  else $error("run admitted on a context owned by slot %0d, not %0d", trigger_owner, re_sb.slot);

  assert property (@(posedge clk) disable iff (in_reset) run_start && trigger_held |->
      trigger_age >= LOAD_LEAD)
  else $error("run admitted %0d cycles after its trigger", trigger_age);

  // CREDITS
  logic signed [CREDIT_W-1:0] credits;
  logic signed [CREDIT_W-1:0] credits_next;

  assign credits_next = credits - CREDIT_W'(re_valid) + CREDIT_W'(credit_give);

  always_ff @(posedge clk) begin
    if (in_reset) begin
      credits <= CREDIT_W'(RE_CREDITS_P);
    end else begin
      credits <= credits_next;
    end
  end

  assert property (@(posedge clk) disable iff (in_reset) credits_next >= 0)
  else $error("RE admitted without a credit");

  assert property (@(posedge clk) disable iff (in_reset) credits_next <= CREDIT_W'(RE_CREDITS_P))
  else $error("credit returned above %0d", RE_CREDITS_P);

  // CONTEXT CLAIM
  assert property (@(posedge clk) disable iff (in_reset) ctx_ch_claim |-> int'(ctx_ch_prb) < NUM_PRB_P)
  else $error("claim of PRB %0d", ctx_ch_prb);

  assert property (@(posedge clk) disable iff (in_reset) ctx_re_trigger |-> int'(ctx_re_prb) < NUM_PRB_P)
  else $error("trigger of PRB %0d", ctx_re_prb);

  assert property (@(posedge clk) disable iff (in_reset) ctx_ch_claim |-> ctx_ch_is_free)
  else $error("claim of a context that is not FREE");

  assert property (@(posedge clk) disable iff (in_reset) ctx_ch_claim |-> !flush)
  else $error("claim while flushing");

  // MATRIX OUTPUT
  logic     [                                  3:0] expected_row;
  mat_hdr_t                                         first_hdr;
  logic                                             mat_held;
  logic     [$bits(mat_hdr) + $bits(mat_row) + 4:0] mat_beat;
  logic     [$bits(mat_hdr) + $bits(mat_row) + 4:0] mat_beat_q;

  assign mat_beat = {mat_hdr, mat_row, mat_row_index, mat_last};

  always_ff @(posedge clk) begin
    if (in_reset) begin
      mat_held <= 1'b0;
    end else begin
      mat_held <= mat_valid && !mat_ready;
    end
    mat_beat_q <= mat_beat;
  end

  always_ff @(posedge clk) begin
    if (in_reset) begin
      expected_row <= '0;
    end else if (mat_valid && mat_ready) begin
      expected_row <= expected_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mat_valid && mat_row_index == '0) begin
      first_hdr <= mat_hdr;
    end
  end

  assert property (@(posedge clk) disable iff (in_reset) mat_held |-> mat_valid && (mat_beat === mat_beat_q))
  else $error("matrix beat changed under backpressure");

  assert property (@(posedge clk) disable iff (in_reset) mat_valid |-> mat_row_index == expected_row)
  else $error("matrix row %0d out of order, expected %0d", mat_row_index, expected_row);

  assert property (@(posedge clk) disable iff (in_reset) mat_valid |-> mat_last == (mat_row_index == 4'd15))
  else $error("last not on row 15");

  assert property (@(posedge clk) disable iff (in_reset) mat_valid && mat_row_index != '0 |->
      mat_hdr == first_hdr)
  else $error("header changed within a matrix");

  assert property (@(posedge clk) disable iff (in_reset) mat_valid |-> !$isunknown(mat_hdr))
  else $error("unknown matrix header");

  // INTERNAL QUEUES
  logic [RUN_PTR_W-1:0] runs_held;
  logic [RUN_PTR_W-1:0] runs_loaded;

  assign runs_held   = re_run_wr - re_run_bind;
  assign runs_loaded = re_run_pend - re_run_bind;

  assert property (@(posedge clk) disable iff (in_reset) runs_held <= RUN_PTR_W'(RUN_DEPTH))
  else $error("run queue overflow");

  assert property (@(posedge clk) disable iff (in_reset) runs_loaded <= runs_held)
  else $error("trigger pointer outside the run queue");

  assert property (@(posedge clk) disable iff (in_reset) ch_row_fire && ch_out_busy
      && ch_out_buf == ch_write_buf |-> ch_out_row > 5'(ch_rx_row))
  else $error("matrix row overwritten before it was sent");

  // COVERAGE
  cover property (@(posedge clk) run_start && ctx_re_trigger);
  cover property (@(posedge clk) re_valid && re_sb.erasure);
  cover property (@(posedge clk) disable iff (in_reset) re_valid && re_sb.error && !re_sb.erasure);
  cover property (@(posedge clk) mat_valid && !mat_ready);
  cover property (@(posedge clk) ctx_ch_claim);
  cover property (@(posedge clk) rsc_valid);
  cover property (@(posedge clk) apr_rsp_valid && !apr_rsp_ready);

endmodule

bind tgl_ingress tgl_ingress_check #(
    .NUM_PRB_P   (NUM_PRB_P),
    .RE_CREDITS_P(RE_CREDITS_P),
    .ITER_EN     (ITER_EN)
) u_ingress_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_reset      (ctl.dp_reset),
    .flush         (ctl.flush),
    .s_re_tvalid   (s_re_tvalid),
    .s_re_tready   (s_re_tready),
    .s_re_tdata    (s_re_tdata),
    .s_re_tlast    (s_re_tlast),
    .s_ch_tvalid   (s_ch_tvalid),
    .s_ch_tready   (s_ch_tready),
    .s_ch_tdata    (s_ch_tdata),
    .s_ch_tlast    (s_ch_tlast),
    .s_apr_tvalid  (s_apr_tvalid),
    .s_apr_tready  (s_apr_tready),
    .s_apr_tdata   (s_apr_tdata),
    .s_apr_tlast   (s_apr_tlast),
    .drain_req     (ctl.drain_req),
    .apr_req_valid (apr.req_valid),
    .apr_req_ready (apr.req_ready),
    .apr_rsp_valid (apr.rsp_valid),
    .apr_rsp_ready (apr.rsp_ready),
    .apr_rsp       ({apr.rsp_llr, apr.rsp_missing, apr.rsp_error}),
    .rsc_valid     (rsc.valid),
    .rsc_ready     (rsc.ready),
    .apr_waiting   (apr_waiting),
    .apr_job_end   (apr_job_end),
    .apr_done      (apr_done),
    .re_valid      (re.valid),
    .re_sb         (re.sb),
    .ctx_re_bank   (ctx_re.bank),
    .ctx_re_prb    (ctx_re.prb),
    .ctx_re_state  (ctx_re.state),
    .ctx_re_owner  (ctx_re.owner),
    .ctx_re_trigger(ctx_re.trigger),
    .ctx_re_entry  (ctx_re.entry),
    .credit_give   (credit.give),
    .ctx_ch_is_free(ctx_ch.is_free),
    .ctx_ch_claim  (ctx_ch.claim),
    .ctx_ch_prb    (ctx_ch.prb),
    .mat_valid     (mat.valid),
    .mat_ready     (mat.ready),
    .mat_last      (mat.last),
    .mat_row_index (mat.row_index),
    .mat_hdr       (mat.hdr),
    .mat_row       (mat.row),
    .re_run_wr     (u_re.run_wr),
    .re_run_pend   (u_re.run_pend),
    .re_run_bind   (u_re.run_bind),
    .ch_row_fire   (u_ch.row_fire),
    .ch_out_busy   (u_ch.out_busy),
    .ch_out_buf    (u_ch.out_buf),
    .ch_out_row    (u_ch.out_row),
    .ch_write_buf  (u_ch.write_buf),
    .ch_rx_row     (u_ch.rx_row)
);
