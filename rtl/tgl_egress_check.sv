// Stream, buffer and credit checks of egress, bound into every instance.
module tgl_egress_check
  import tgl_pkg::*;
#(
    parameter int RE_CREDITS_P = RE_CREDITS
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic drain_req,
    input logic drain_done,

    input logic res_valid,
    input logic give,
    input logic job_valid,
    input logic [TAG_W-1:0] job_tag,
    input logic job_advance,
    input logic beat_rescore,
    input logic rescored_valid,
    input logic rescored_ready,
    input logic re_out,
    input logic job_done,

    input logic                   tvalid,
    input logic                   tready,
    input logic [     AXIS_W-1:0] tdata,
    input logic [AXIS_KEEP_W-1:0] tkeep,
    input logic                   tlast,
    input logic [    TUSER_W-1:0] tuser,

    input logic [$clog2(RE_CREDITS_P):0] write_ptr,
    input logic [$clog2(RE_CREDITS_P):0] fetch_ptr
);

  localparam int COUNT_W = $clog2(RE_CREDITS_P) + 2;

  logic reset;
  logic [COUNT_W-1:0] outstanding;  // REs taken in and not yet returned as credits
  logic [COUNT_W-1:0] buffered;

  assign reset = !rst_n || dp_reset;

  // PREVIOUS CYCLE
  logic                   was_reset;
  logic                   drain_req_q;
  logic                   tvalid_q;
  logic                   tready_q;
  logic [     AXIS_W-1:0] tdata_q;
  logic [AXIS_KEEP_W-1:0] tkeep_q;
  logic                   tlast_q;
  logic [    TUSER_W-1:0] tuser_q;

  always_ff @(posedge clk) begin
    was_reset   <= reset;
    drain_req_q <= drain_req;
    tvalid_q    <= tvalid;
    tready_q    <= tready;
    tdata_q     <= tdata;
    tkeep_q     <= tkeep;
    tlast_q     <= tlast;
    tuser_q     <= tuser;
  end
  assign buffered = COUNT_W'($bits(write_ptr)'(write_ptr - fetch_ptr));

  always_ff @(posedge clk) begin
    if (reset) outstanding <= '0;
    else outstanding <= outstanding + COUNT_W'(res_valid) - COUNT_W'(give);
  end

  // RESETS
  assert property (@(posedge clk) reset |-> !tvalid)
  else $error("m_llr_tvalid high during reset");

  // AXI4-STREAM SOURCE
  assert property (@(posedge clk) disable iff (reset) !$isunknown(tvalid))
  else $error("m_llr_tvalid unknown");

  assert property (@(posedge clk) disable iff (reset) tvalid |-> !$isunknown(
      {tdata, tkeep, tlast, tuser}
  ))
  else $error("m_llr beat unknown");

  assert property (@(posedge clk) disable iff (reset || was_reset)
      tvalid_q && !tready_q |-> tvalid && tdata == tdata_q && tkeep == tkeep_q &&
      tlast == tlast_q && tuser == tuser_q)
  else $error("m_llr beat changed or withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (reset)
      tvalid |-> (tkeep & (tkeep + AXIS_KEEP_W'(1))) == '0)
  else $error("m_llr_tkeep not contiguous from byte 0");

  assert property (@(posedge clk) disable iff (reset)
      tvalid && tkeep == '0 |-> tlast && tuser[TAG_W] && drain_req)
  else $error("empty m_llr beat outside a drain");

  // RESULT BUFFER AND CREDITS
  assert property (@(posedge clk) disable iff (reset) res_valid |=> !res_valid [* RE_CYCLES - 1])
  else $error("results closer than %0d cycles", RE_CYCLES);

  assert property (@(posedge clk) disable iff (reset) outstanding <= COUNT_W'(RE_CREDITS_P))
  else $error("more than %0d REs held, credits overrun", RE_CREDITS_P);

  assert property (@(posedge clk) disable iff (reset) give |-> outstanding != '0)
  else $error("credit returned with no RE held");

  assert property (@(posedge clk) disable iff (reset) buffered <= COUNT_W'(RE_CREDITS_P))
  else $error("result buffer overflow");

  assert property (@(posedge clk) disable iff (reset) give == (re_out && !beat_rescore))
  else $error("credit and re_out disagree");

  // JOBS
  assert property (@(posedge clk) disable iff (reset) job_advance |-> job_valid)
  else $error("job advance with no job at the egress pointer");

  assert property (@(posedge clk) disable iff (reset) job_advance == job_done)
  else $error("job advance and job_done disagree");

  assert property (@(posedge clk) disable iff (reset) job_done |-> re_out)
  else $error("job done without its last RE");

  // Beats leave in job order, so every beat with LLRs belongs to the job at the egress pointer.
  assert property (@(posedge clk) disable iff (reset) tvalid && tkeep != '0 |-> job_valid &&
      tuser[TAG_W-1:0] == job_tag)
  else $error("m_llr beat of tag %0d while the oldest job has tag %0d", tuser[TAG_W-1:0], job_tag);

  // RESCORED REs
  assert property (@(posedge clk) disable iff (reset) rescored_ready |-> rescored_valid && !res_valid)
  else $error("rescored RE taken in a cycle with a detection result or without a beat");

  // DRAIN
  assert property (@(posedge clk) disable iff (reset || was_reset)
      drain_req && drain_req_q && tvalid && !tvalid_q |-> tkeep == '0 && tlast && tuser[TAG_W])
  else $error("beat other than the closing beat started during a drain");

  assert property (@(posedge clk) disable iff (reset) drain_done |-> !tvalid)
  else $error("beat presented after drain_done");

  assert property (@(posedge clk) disable iff (reset) drain_done |=> drain_done)
  else $error("drain_done dropped before dp_reset");

  // COVERAGE
  cover property (@(posedge clk) tvalid && !tready);
  cover property (@(posedge clk) tvalid && tready && tlast);
  cover property (@(posedge clk) tvalid && tkeep == '0);
  cover property (@(posedge clk) outstanding == COUNT_W'(RE_CREDITS_P));
  cover property (@(posedge clk) rescored_valid && rescored_ready);
  cover property (@(posedge clk) rescored_valid && !rescored_ready);

endmodule

bind tgl_egress tgl_egress_check #(
    .RE_CREDITS_P(RE_CREDITS_P)
) u_egress_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_reset      (ctl.dp_reset),
    .drain_req     (ctl.drain_req),
    .drain_done    (ctl.drain_done),
    .res_valid     (res.valid),
    .give          (credit.give),
    .job_valid     (job.valid),
    .job_tag       (job.desc.tag),
    .beat_rescore  (beat_rescore),
    .rescored_valid(rescored.valid),
    .rescored_ready(rescored.ready),
    .job_advance   (job.advance),
    .re_out        (evt.re_out),
    .job_done      (evt.job_done),
    .tvalid        (m_llr_tvalid),
    .tready        (m_llr_tready),
    .tdata         (m_llr_tdata),
    .tkeep         (m_llr_tkeep),
    .tlast         (m_llr_tlast),
    .tuser         (m_llr_tuser),
    .write_ptr     (write_ptr),
    .fetch_ptr     (fetch_ptr)
);
