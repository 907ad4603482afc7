// Stream inputs of the detector: RE admission, channel matrix sorting and the a priori port.
module tgl_ingress
  import tgl_pkg::*;
#(
    parameter int NUM_PRB_P    = NUM_PRB,     // PRBs per bank
    parameter int RE_CREDITS_P = RE_CREDITS,
    parameter bit ITER_EN      = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              s_re_tvalid,
    output logic                              s_re_tready,
    input  logic                 [AXIS_W-1:0] s_re_tdata,
    input  logic                              s_re_tlast,
    input  logic                              s_ch_tvalid,
    output logic                              s_ch_tready,
    input  logic                 [AXIS_W-1:0] s_ch_tdata,
    input  logic                              s_ch_tlast,
    input  logic                              s_apr_tvalid,
    output logic                              s_apr_tready,
    input  logic                 [AXIS_W-1:0] s_apr_tdata,
    input  logic                              s_apr_tlast,
           tgl_job_if.client                  job_re,
           tgl_job_if.client                  job_ch,
           tgl_ctx_re_if.ingress              ctx_re,
           tgl_ctx_ch_if.ingress              ctx_ch,
           tgl_re_if.source                   re,
           tgl_mat_if.source                  mat,
           tgl_credit_if.ingress              credit,
           tgl_rsc_if.source                  rsc,
           tgl_apr_if.ingress                 apr,
           tgl_ctl_if.unit                    ctl,
           tgl_evt_if.ingress                 evt
);

  logic                  re_in;
  logic                  re_early_last;
  logic                  re_late_last;
  logic  [JOB_SEQ_W-1:0] re_seq;
  wait_e                 re_waiting;
  logic                  matrix_in;
  logic                  ch_early_last;
  logic                  ch_late_last;
  logic  [JOB_SEQ_W-1:0] ch_seq;
  wait_e                 ch_waiting;

  // DRAINING
  // The input streams stop for the drain phase of a soft reset, so no beat is taken between the
  // SOFT_RESET write and the flush.
  logic                  s_re_valid;
  logic                  s_re_ready;
  logic                  s_ch_valid;
  logic                  s_ch_ready;

  assign s_re_valid  = s_re_tvalid && !ctl.drain_req;
  assign s_re_tready = s_re_ready && !ctl.drain_req;
  assign s_ch_valid  = s_ch_tvalid && !ctl.drain_req;
  assign s_ch_tready = s_ch_ready && !ctl.drain_req;

  // RE SIDE
  // Two assembled REs are enough to keep admission busy at full rate, and a deeper queue would only add
  // waiting time to the RE latency.
  tgl_ingress_re #(
      .RE_CREDITS_P(RE_CREDITS_P),
      .FIFO_DEPTH  (2),
      .ITER_EN     (ITER_EN)
  ) u_re (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_reset   (ctl.dp_reset),
      .flush      (ctl.flush),
      .s_re_tvalid(s_re_valid),
      .s_re_tready(s_re_ready),
      .s_re_tdata (s_re_tdata),
      .s_re_tlast (s_re_tlast),
      .job        (job_re),
      .ctx        (ctx_re),
      .re         (re),
      .credit     (credit),
      .rsc        (rsc),
      .re_in      (re_in),
      .early_last (re_early_last),
      .late_last  (re_late_last),
      .job_seq    (re_seq),
      .waiting    (re_waiting)
  );

  // CHANNEL SIDE
  // The row buffers are a unit of their own beside channel ingress, to keep each under the size that
  // is laid out whole.
  tgl_ch_rows_if ch_rows ();

  tgl_ingress_ch u_ch (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_reset   (ctl.dp_reset),
      .flush      (ctl.flush),
      .s_ch_tvalid(s_ch_valid),
      .s_ch_tready(s_ch_ready),
      .s_ch_tdata (s_ch_tdata),
      .s_ch_tlast (s_ch_tlast),
      .job        (job_ch),
      .ctx        (ctx_ch),
      .mat        (mat),
      .rows       (ch_rows),
      .matrix_in  (matrix_in),
      .early_last (ch_early_last),
      .late_last  (ch_late_last),
      .job_seq    (ch_seq),
      .waiting    (ch_waiting)
  );

  tgl_ingress_ch_rows u_ch_rows (
      .clk (clk),
      .rows(ch_rows)
  );

  // A PRIORI PORT
  logic apr_early_last;
  logic apr_late_last;
  logic apr_waiting;
  logic apr_job_end;

  if (ITER_EN) begin : g_apr
    tgl_ingress_apr u_apr (
        .clk         (clk),
        .rst_n       (rst_n),
        .dp_reset    (ctl.dp_reset),
        .flush       (ctl.flush),
        .drain_req   (ctl.drain_req),
        .s_apr_tvalid(s_apr_tvalid),
        .s_apr_tready(s_apr_tready),
        .s_apr_tdata (s_apr_tdata),
        .s_apr_tlast (s_apr_tlast),
        .apr         (apr),
        .early_last  (apr_early_last),
        .late_last   (apr_late_last),
        .waiting     (apr_waiting),
        .job_end     (apr_job_end)
    );
  end else begin : g_no_apr
    // Without the iterative pass no rescore job exists, so s_apr never takes a beat, not even while
    // flushing.
    logic unused_apr;

    assign s_apr_tready = 1'b0;
    assign apr_early_last = 1'b0;
    assign apr_late_last = 1'b0;
    assign apr_waiting = 1'b0;
    assign apr_job_end = 1'b0;
    assign apr.req_ready = 1'b0;
    assign apr.rsp_valid = 1'b0;
    assign apr.rsp_llr = '0;
    assign apr.rsp_missing = 1'b0;
    assign apr.rsp_error = 1'b0;
    assign unused_apr = ^{s_apr_tvalid, s_apr_tdata, s_apr_tlast, apr.req_valid,
                          apr.req_bytes, apr.req_last, apr.rsp_ready};
  end

  // EVENTS
  // The register file compares each side's seq with the oldest job of the table. Rescore jobs leave
  // the RE side when handed over, so the a priori side reports them by the count of those it has ended.
  logic [JOB_SEQ_W-1:0] apr_done;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      apr_done <= '0;
    end else if (apr_job_end) begin
      apr_done <= apr_done + 1'b1;
    end
  end

  // WAIT STATUS
  // The wait and seq outputs leave from registers, so no path runs from the stream ports into the
  // STATUS logic of the register file, which keeps the oldest job one cycle late to match.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.ch_seq <= '0;
      evt.ch_waiting <= WAIT_NONE;
      evt.re_seq <= '0;
      evt.re_waiting <= WAIT_NONE;
      evt.apr_waiting <= 1'b0;
      evt.apr_done <= '0;
    end else begin
      evt.ch_seq <= ch_seq;
      evt.ch_waiting <= ch_waiting;
      evt.re_seq <= re_seq;
      evt.re_waiting <= re_waiting;
      evt.apr_waiting <= apr_waiting;
      evt.apr_done <= apr_done;
    end
  end

  assign evt.re_in = re_in;
  assign evt.matrix_in = matrix_in;
  assign evt.re_early_last = re_early_last;
  assign evt.re_late_last = re_late_last;
  assign evt.ch_early_last = ch_early_last;
  assign evt.ch_late_last = ch_late_last;
  assign evt.apr_early_last = apr_early_last;
  assign evt.apr_late_last = apr_late_last;

endmodule
