// RE path latency and output order checks from admission to m_llr, bound into the top level.
module tgl_order_sva
  import tgl_pkg::*;
#(
    parameter int PIPE_LAT = ROT_LAT + KB_LAT + LLR_LAT,
    parameter int RE_CREDITS_P = RE_CREDITS
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    input logic   re_valid,
    input re_sb_t re_sb,
    input logic   res_valid,
    input re_sb_t res_sb,

    input logic                   beat_rescore,  // rescored REs were never admitted
    input logic                   tvalid,
    input logic                   tready,
    input logic [AXIS_KEEP_W-1:0] tkeep,
    input logic                   tlast,
    input logic [    TUSER_W-1:0] tuser
);

  localparam int DEPTH = RE_CREDITS_P + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int PIPE_W = $clog2(PIPE_LAT + 1);
  localparam int BYTES_W = $clog2(MAX_LAYERS * 8 + 1);

  logic reset;

  assign reset = !rst_n || dp_reset;

  // PIPELINE CONTRACT
  // Rotation, tree search and LLR together delay every admitted RE by exactly PIPE_LAT cycles and
  // pass its sideband through unchanged.
  logic   [PIPE_LAT-1:0] pipe_valid;
  re_sb_t                pipe_sb    [PIPE_LAT];
  logic   [  PIPE_W-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (reset) begin
      pipe_valid <= '0;
      since_reset <= '0;
    end else begin
      pipe_valid <= {pipe_valid[PIPE_LAT-2:0], re_valid};
      if (since_reset != PIPE_W'(PIPE_LAT)) since_reset <= since_reset + 1'b1;
    end
    pipe_sb[0] <= re_sb;
    for (int stage = 1; stage < PIPE_LAT; stage++) pipe_sb[stage] <= pipe_sb[stage-1];
  end

  assert property (@(posedge clk) disable iff (reset)
      since_reset == PIPE_W'(PIPE_LAT) |-> res_valid == pipe_valid[PIPE_LAT-1])
  else $error("result not %0d cycles after its RE", PIPE_LAT);

  assert property (@(posedge clk) disable iff (reset) res_valid |->
      res_sb.slot == pipe_sb[PIPE_LAT-1].slot && res_sb.re_index == pipe_sb[PIPE_LAT-1].re_index &&
      res_sb.tag == pipe_sb[PIPE_LAT-1].tag && res_sb.last_of_job == pipe_sb[PIPE_LAT-1].last_of_job)
  else $error("result sideband of slot %0d RE %0d changed in the pipeline", res_sb.slot,
              res_sb.re_index);

  // ADMISSION ORDER AT THE OUTPUT
  logic   [PTR_W-1:0] wr_ptr;
  logic   [PTR_W-1:0] rd_ptr;
  logic   [  PTR_W:0] held;
  re_sb_t             exp_sb    [DEPTH];
  logic               exp_two   [DEPTH];
  logic [BYTES_W-1:0] exp_bytes [DEPTH];
  logic [BYTES_W-1:0] beat_bytes;
  logic [AXIS_KEEP_W-1:0] exp_keep;
  logic               second;
  logic               head_end;
  logic               handshake;
  logic               re_end;

  assign handshake = tvalid && tready && tkeep != '0 && !beat_rescore;
  assign head_end = !exp_two[rd_ptr] || second;
  assign re_end = handshake && head_end;
  assign beat_bytes = second ? exp_bytes[rd_ptr] - BYTES_W'(AXIS_KEEP_W) : exp_bytes[rd_ptr];

  always_comb begin
    for (int index = 0; index < AXIS_KEEP_W; index++) exp_keep[index] = BYTES_W'(index) < beat_bytes;
  end

  always_ff @(posedge clk) begin
    if (re_valid) begin
      exp_sb[wr_ptr]  <= re_sb;
      exp_two[wr_ptr] <= int'(re_sb.layers) * bits_per_symbol(re_sb.modulation) > AXIS_KEEP_W;
      exp_bytes[wr_ptr] <= BYTES_W'(int'(re_sb.layers) * bits_per_symbol(re_sb.modulation));
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      held <= '0;
      second <= 1'b0;
    end else begin
      if (re_valid) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (re_end) rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      held <= held + (PTR_W + 1)'(re_valid) - (PTR_W + 1)'(re_end);
      if (handshake) second <= !head_end;
    end
  end

  assert property (@(posedge clk) disable iff (reset) held <= (PTR_W + 1)'(RE_CREDITS_P))
  else $error("more REs admitted and not sent than credits");

  assert property (@(posedge clk) disable iff (reset) handshake |-> held != '0)
  else $error("m_llr beat with no admitted RE");

  assert property (@(posedge clk) disable iff (reset) handshake |->
      tuser[TAG_W-1:0] == exp_sb[rd_ptr].tag && tlast == (head_end && exp_sb[rd_ptr].last_of_job))
  else $error("m_llr beat of RE %0d of slot %0d out of admission order", exp_sb[rd_ptr].re_index,
              exp_sb[rd_ptr].slot);

  assert property (@(posedge clk) disable iff (reset) handshake |-> tkeep == exp_keep)
  else $error("m_llr beat of RE %0d of slot %0d with TKEEP %h, expected %h for %0d layers",
              exp_sb[rd_ptr].re_index, exp_sb[rd_ptr].slot, tkeep, exp_keep, exp_sb[rd_ptr].layers);

  // JOB HAND-OVER
  logic [PTR_W-1:0] next_ptr;  // RE admitted after the head

  assign next_ptr = (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;

  // COVERAGE
  cover property (@(posedge clk) re_end && tlast && held >= (PTR_W + 1)'(2) &&
                  exp_sb[next_ptr].layers != exp_sb[rd_ptr].layers);
  cover property (@(posedge clk) re_end && tlast && exp_sb[rd_ptr].lane);
  cover property (@(posedge clk) re_end && tlast && !exp_sb[rd_ptr].lane);

endmodule

bind tgl_top tgl_order_sva #(
    .RE_CREDITS_P(RE_CREDITS_P)
) u_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .dp_reset (ctl.dp_reset),
    .re_valid (re.valid),
    .re_sb    (re.sb),
    .res_valid(res.valid),
    .res_sb   (res.sb),
    .beat_rescore(u_egress.beat_rescore),
    .tvalid   (m_llr_tvalid),
    .tready   (m_llr_tready),
    .tkeep    (m_llr_tkeep),
    .tlast    (m_llr_tlast),
    .tuser    (m_llr_tuser)
);
