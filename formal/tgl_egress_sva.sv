// Result order, framing, credit and progress checks of egress, bound into every instance.
module tgl_egress_sva
  import tgl_pkg::*;
#(
    parameter int PROGRESS_BOUND = 8,
    parameter int DRAIN_BOUND = 8
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic drain_req,
    input logic drain_done,

    input logic                                res_valid,
    input re_sb_t                              res_sb,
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

  localparam int DEPTH = RE_CREDITS + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int BYTES_W = $clog2(MAX_LAYERS * 8 + 1);
  localparam int COUNT_W = $clog2(PROGRESS_BOUND + DRAIN_BOUND + 2);

  logic reset;

  assign reset = !rst_n || dp_reset;

  // EXPECTED RESULTS
  logic   [MAX_LAYERS*8*LLR_W-1:0] exp_data  [DEPTH];
  re_sb_t                          exp_sb    [DEPTH];
  logic   [         BYTES_W-1:0]   exp_bytes [DEPTH];
  logic   [           PTR_W-1:0]   wr_ptr;
  logic   [           PTR_W-1:0]   rd_ptr;
  logic   [             PTR_W:0]   held;

  always_ff @(posedge clk) begin
    if (res_valid) begin
      exp_data[wr_ptr]  <= res_packed;
      exp_sb[wr_ptr]    <= res_sb;
      exp_bytes[wr_ptr] <= res_bytes;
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
  assign head_two = exp_bytes[rd_ptr] > BYTES_W'(AXIS_KEEP_W);
  assign head_end = !head_two || second;
  assign head_flag = exp_sb[rd_ptr].error || exp_sb[rd_ptr].erasure;
  assign beat_bytes = second ? exp_bytes[rd_ptr] - BYTES_W'(AXIS_KEEP_W) : exp_bytes[rd_ptr];
  assign exp_beat = second ? exp_data[rd_ptr][AXIS_W+:AXIS_W] : exp_data[rd_ptr][AXIS_W-1:0];
  assign exp_tlast = head_end && exp_sb[rd_ptr].last_of_job;
  assign exp_error = head_flag || (exp_tlast && job_flag);
  assign re_end = handshake && !closing && head_end;

  always_comb begin
    for (int index = 0; index < AXIS_KEEP_W; index++) begin
      exp_keep[index] = BYTES_W'(index) < beat_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      held <= '0;
      second <= 1'b0;
      job_open <= 1'b0;
      job_flag <= 1'b0;
      open_tag <= '0;
    end else begin
      if (res_valid) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (re_end) rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      held <= held + (PTR_W + 1)'(res_valid) - (PTR_W + 1)'(re_end);
      if (handshake && closing) begin
        job_open <= 1'b0;
      end else if (handshake) begin
        job_open <= !tlast;
        open_tag <= tuser[TAG_W-1:0];
        second   <= !head_end;
        if (head_end) job_flag <= exp_tlast ? 1'b0 : job_flag || head_flag;
      end
    end
  end

  // ORDER AND FRAMING
  assert property (@(posedge clk) disable iff (reset) tvalid && !closing |-> held != '0)
  else $error("m_llr beat with no RE held");

  assert property (@(posedge clk) disable iff (reset) handshake && !closing |->
      tuser[TAG_W-1:0] == exp_sb[rd_ptr].tag && tdata == exp_beat)
  else $error("m_llr beat out of order");

  assert property (@(posedge clk) disable iff (reset) handshake && !closing |->
      tkeep == exp_keep && tlast == exp_tlast && tuser[TAG_W] == exp_error)
  else $error("m_llr beat framing wrong");

  assert property (@(posedge clk) disable iff (reset) handshake && closing |->
      drain_req && job_open && tlast && tuser == {1'b1, open_tag})
  else $error("closing beat outside an open job's drain");

  // CREDITS
  assert property (@(posedge clk) disable iff (reset) give == re_end)
  else $error("credit not returned once per RE");

  assert property (@(posedge clk) disable iff (reset) job_advance == (re_end && exp_tlast))
  else $error("job advance not on its last RE");

  assert property (@(posedge clk) disable iff (reset) held <= (PTR_W + 1)'(RE_CREDITS))
  else $error("more REs held than credits");

  // PROGRESS
  // The RE counter stops in a drain, and both run only while the sink is ready.
  logic [COUNT_W-1:0] wait_count;
  logic [COUNT_W-1:0] drain_count;

  always_ff @(posedge clk) begin
    if (reset || !tready || drain_req || held == '0 || give) wait_count <= '0;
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

bind tgl_egress tgl_egress_sva u_egress_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .dp_reset   (ctl.dp_reset),
    .drain_req  (ctl.drain_req),
    .drain_done (ctl.drain_done),
    .res_valid  (res.valid),
    .res_sb     (res.sb),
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
