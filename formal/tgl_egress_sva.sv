// Result order, framing, credit and progress checks of egress, bound into every instance.
module tgl_egress_sva
  import tgl_pkg::*;
#(
    parameter int PROGRESS_BOUND = 8,
    parameter int DRAIN_BOUND = 8,
    parameter int RE_CREDITS_P = RE_CREDITS,
    parameter int JOB_DEPTH_P = JOB_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic drain_req,
    input logic drain_done,

    input logic                                res_valid,
    input logic                                rescored_take,  // a rescored RE enters instead
    input logic                                beat_rescore,  // the presented beat is of a rescored RE
    input re_sb_t                              res_sb,
    input logic                                res_end_flag,  // flagged on the RE's last beat only
    input logic   [MAX_LAYERS*8*LLR_W-1:0]     res_packed,
    input logic   [$clog2(MAX_LAYERS*8+1)-1:0] res_bytes,
    input logic                                give,
    input logic                                job_advance,

    input logic                   tvalid,
    input logic                   tready,
    input logic [     AXIS_W-1:0] tdata,
    input logic [AXIS_KEEP_W-1:0] tkeep,
    input logic                   tlast,
    input logic [    TUSER_W-1:0] tuser
);

  localparam int DEPTH = RE_CREDITS_P + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int BYTES_W = $clog2(MAX_LAYERS * 8 + 1);
  localparam int COUNT_W = $clog2(PROGRESS_BOUND + DRAIN_BOUND + 2);

  logic reset;

  assign reset = !rst_n || dp_reset;

  // EXPECTED RESULTS
  // Detection results and rescored REs are queued apart, since each arrives in its own order and
  // egress merges them by job.
  localparam int SOURCES = 2;

  logic   [MAX_LAYERS*8*LLR_W-1:0] exp_data  [SOURCES][DEPTH];
  re_sb_t                          exp_sb    [SOURCES][DEPTH];
  logic   [         BYTES_W-1:0]   exp_bytes [SOURCES][DEPTH];
  logic                            exp_end   [SOURCES][DEPTH];
  logic   [           PTR_W-1:0]   wr_ptr    [SOURCES];
  logic   [           PTR_W-1:0]   rd_ptr    [SOURCES];
  logic   [             PTR_W:0]   held      [SOURCES];
  logic                            in_valid;
  logic                            in_source;
  logic                            out_source;

  assign in_valid = res_valid || rescored_take;
  assign in_source = !res_valid;
  assign out_source = beat_rescore;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      exp_data[in_source][wr_ptr[in_source]]  <= res_packed;
      exp_sb[in_source][wr_ptr[in_source]]    <= res_sb;
      exp_bytes[in_source][wr_ptr[in_source]] <= res_bytes;
      exp_end[in_source][wr_ptr[in_source]]   <= res_end_flag;
    end
  end

  // OUTPUT TRACKING
  logic                   handshake;
  logic                   closing;
  logic                   second;
  logic                   head_two;
  logic                   head_end;
  logic                   job_open;
  logic                   job_flag;
  logic                   head_flag;
  logic [      TAG_W-1:0] open_tag;
  logic [    BYTES_W-1:0] beat_bytes;
  logic [AXIS_KEEP_W-1:0] exp_keep;
  logic [     AXIS_W-1:0] exp_beat;
  logic                   exp_tlast;
  logic                   exp_error;
  logic                   re_end;

  assign handshake = tvalid && tready;
  assign closing = tkeep == '0;
  re_sb_t                          head_sb;
  logic   [         BYTES_W-1:0]   head_bytes;
  logic   [MAX_LAYERS*8*LLR_W-1:0] head_data;

  assign head_sb = exp_sb[out_source][rd_ptr[out_source]];
  assign head_bytes = exp_bytes[out_source][rd_ptr[out_source]];
  assign head_data = exp_data[out_source][rd_ptr[out_source]];
  assign head_two = head_bytes > BYTES_W'(AXIS_KEEP_W);
  assign head_end = !head_two || second;
  assign head_flag = head_sb.error || head_sb.erasure;
  assign beat_bytes = second ? head_bytes - BYTES_W'(AXIS_KEEP_W) : head_bytes;
  assign exp_beat = second ? head_data[AXIS_W+:AXIS_W] : head_data[AXIS_W-1:0];
  assign exp_tlast = head_end && head_sb.last_of_job;
  assign exp_error = head_flag || (head_end && exp_end[out_source][rd_ptr[out_source]])
      || (exp_tlast && job_flag);
  assign re_end = handshake && !closing && head_end;

  always_comb begin
    for (int index = 0; index < AXIS_KEEP_W; index++) begin
      exp_keep[index] = BYTES_W'(index) < beat_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      wr_ptr <= '{default: '0};
      rd_ptr <= '{default: '0};
      held <= '{default: '0};
      second <= 1'b0;
      job_open <= 1'b0;
      job_flag <= 1'b0;
      open_tag <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        logic push;
        logic pop;
        push = in_valid && (int'(in_source) == source);
        pop = re_end && (int'(out_source) == source);
        if (push) wr_ptr[source] <= (wr_ptr[source] == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr[source] + 1'b1;
        if (pop) rd_ptr[source] <= (rd_ptr[source] == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr[source] + 1'b1;
        held[source] <= held[source] + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
      end
      if (handshake && closing) begin
        job_open <= 1'b0;
      end else if (handshake) begin
        job_open <= !tlast;
        open_tag <= tuser[TAG_W-1:0];
        second   <= !head_end;
        if (head_end) job_flag <= exp_tlast ? 1'b0 : job_flag || (head_flag && !out_source);
      end
    end
  end

  // ORDER AND FRAMING
  assert property (@(posedge clk) disable iff (reset) tvalid && !closing |-> held[out_source] != '0)
  else $error("m_llr beat with no RE held");

  assert property (@(posedge clk) disable iff (reset) handshake && !closing |->
      tuser[TAG_W-1:0] == head_sb.tag && tdata == exp_beat)
  else $error("m_llr beat out of order");

  assert property (@(posedge clk) disable iff (reset) handshake && !closing |->
      tkeep == exp_keep && tlast == exp_tlast && tuser[TAG_W] == exp_error)
  else $error("m_llr beat framing wrong");

  assert property (@(posedge clk) disable iff (reset) handshake && closing |->
      drain_req && job_open && tlast && tuser == {1'b1, open_tag})
  else $error("closing beat outside an open job's drain");

  // CREDITS
  assert property (@(posedge clk) disable iff (reset) give == (re_end && !out_source))
  else $error("credit not returned once per RE");

  assert property (@(posedge clk) disable iff (reset) job_advance == (re_end && exp_tlast))
  else $error("job advance not on its last RE");

  assert property (@(posedge clk) disable iff (reset) held[0] <= (PTR_W + 1)'(RE_CREDITS_P))
  else $error("more REs held than credits");

  // PROGRESS
  // The RE counter stops in a drain, and both run only while the sink is ready. An RE is due once
  // every earlier job has left, which with slots handed out in push order means its slot follows
  // that of the last job out.
  logic [ SLOT_W-1:0] out_slot;
  logic               due;
  logic [COUNT_W-1:0] wait_count;
  logic [COUNT_W-1:0] drain_count;

  assign due = (held[0] != '0 && exp_sb[0][rd_ptr[0]].slot == out_slot)
      || (held[1] != '0 && exp_sb[1][rd_ptr[1]].slot == out_slot);

  always_ff @(posedge clk) begin
    if (reset) out_slot <= '0;
    else if (re_end && exp_tlast) begin
      out_slot <= (head_sb.slot == SLOT_W'(JOB_DEPTH_P - 1)) ? '0 : head_sb.slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reset || !tready || drain_req || !due || re_end) wait_count <= '0;
    else wait_count <= wait_count + 1'b1;
    if (reset || !tready || !drain_req || drain_done) drain_count <= '0;
    else drain_count <= drain_count + 1'b1;
  end

  assert property (@(posedge clk) disable iff (reset) wait_count < COUNT_W'(PROGRESS_BOUND))
  else $error("held RE not sent within %0d ready cycles", PROGRESS_BOUND);

  assert property (@(posedge clk) disable iff (reset) drain_count < COUNT_W'(DRAIN_BOUND))
  else $error("drain not done within %0d ready cycles", DRAIN_BOUND);

  // COVERAGE
  cover property (@(posedge clk) re_end && exp_tlast);
  cover property (@(posedge clk) handshake && !closing && second);
  cover property (@(posedge clk) handshake && closing);

endmodule

bind tgl_egress tgl_egress_sva #(
    .RE_CREDITS_P(RE_CREDITS_P),
    .JOB_DEPTH_P (JOB_DEPTH_P)
) u_egress_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .dp_reset   (ctl.dp_reset),
    .drain_req  (ctl.drain_req),
    .drain_done (ctl.drain_done),
    .res_valid  (res.valid),
    .rescored_take(take_rescored),
    .beat_rescore(beat_rescore),
    .res_sb     (take_rescored ? rescored.sb : res.sb),
    .res_end_flag(take_rescored ? rescored.job_error : res.sb.job_error),
    .res_packed (in_packed),
    .res_bytes  (in_bytes),
    .give       (credit.give),
    .job_advance(job.advance),
    .tvalid     (m_llr_tvalid),
    .tready     (m_llr_tready),
    .tdata      (m_llr_tdata),
    .tkeep      (m_llr_tkeep),
    .tlast      (m_llr_tlast),
    .tuser      (m_llr_tuser)
);
