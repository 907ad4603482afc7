// Formal harness of egress with a free result source, a free sink and the soft reset sequence.
module tgl_egress_formal
  import tgl_pkg::*;
#(
    parameter int PROGRESS_BOUND = 8,
    parameter int DRAIN_BOUND = 8,
    parameter int RESET_CYCLES = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 soft_reset,
    input logic                 res_valid,
    input logic [    TAG_W-1:0] res_tag,
    input logic                 res_last,
    input logic                 res_erasure,
    input logic                 res_error,
    input logic [  LAYER_W-1:0] res_layers,
    input mod_e                 res_modulation,
    input logic [   PERM_W-1:0] res_perm,
    input logic                 m_llr_tready
);

  localparam int DEPTH = RE_CREDITS;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int ID_W = PTR_W + 2;
  localparam int BYTES_W = $clog2(MAX_LAYERS * 8 + 1);
  localparam int GAP_W = $clog2(RE_CYCLES + 1);
  localparam int STALL_W = $clog2(PROGRESS_BOUND + DRAIN_BOUND + 2);
  localparam int PHASE_W = $clog2(RESET_CYCLES + 1);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // SOFT RESET SEQUENCE
  typedef enum logic [1:0] {
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_RESET
  } phase_e;

  phase_e               phase;
  logic   [PHASE_W-1:0] reset_count;

  tgl_ctl_if    ctl ();
  tgl_res_if    res ();
  tgl_credit_if credit ();
  tgl_job_if    job ();
  tgl_evt_if    evt ();
  tgl_iter_res_if rescored ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_RUN;
      reset_count <= '0;
    end else begin
      case (phase)
        PHASE_RUN: if (soft_reset) phase <= PHASE_DRAIN;
        PHASE_DRAIN: begin
          if (ctl.drain_done) begin
            phase <= PHASE_RESET;
            reset_count <= '0;
          end
        end
        default: begin
          reset_count <= reset_count + 1'b1;
          if (reset_count == PHASE_W'(RESET_CYCLES - 1)) phase <= PHASE_RUN;
        end
      endcase
    end
  end

  assign ctl.drain_req = phase == PHASE_DRAIN;
  assign ctl.dp_reset = phase == PHASE_RESET;
  assign ctl.flush = 1'b0;

  logic reset;
  logic checking;

  assign reset = !rst_n || ctl.dp_reset;
  assign checking = started && !reset;

  // RESULT SOURCE
  // Every LLR byte of a result carries its sequence number, so each output beat names its RE.
  logic [ID_W-1:0] in_id;
  logic [ID_W-1:0] out_id;

  always_comb begin
    res.valid = res_valid;
    res.sb = '0;
    res.sb.tag = res_tag;
    res.sb.last_of_job = res_last;
    res.sb.erasure = res_erasure;
    res.sb.error = res_error;
    res.sb.layers = res_layers;
    res.sb.modulation = res_modulation;
    res.perm = res_perm;
    res.llr = {(MAX_LAYERS * 8) {LLR_W'(in_id)}};
  end

  assign job.valid = 1'b1;
  assign job.slot = '0;
  assign job.desc = '0;

  // DUT
  logic                   m_llr_tvalid;
  logic [     AXIS_W-1:0] m_llr_tdata;
  logic [AXIS_KEEP_W-1:0] m_llr_tkeep;
  logic                   m_llr_tlast;
  logic [    TUSER_W-1:0] m_llr_tuser;

  // The harness has no iterative pass.
  assign rescored.valid = 1'b0;
  assign rescored.sb = '0;
  assign rescored.perm = '0;
  assign rescored.llr = '0;
  assign rescored.job_error = 1'b0;

  tgl_egress u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl),
      .res         (res),
      .rescored    (rescored),
      .credit      (credit),
      .job         (job),
      .evt         (evt),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tkeep (m_llr_tkeep),
      .m_llr_tlast (m_llr_tlast),
      .m_llr_tuser (m_llr_tuser)
  );

  // EXPECTED RESULTS
  logic [  PTR_W:0] wr_ptr;
  logic [  PTR_W:0] rd_ptr;
  logic [  PTR_W:0] held;
  logic [TAG_W-1:0] exp_tag     [DEPTH];
  logic             exp_last    [DEPTH];
  logic             exp_flag    [DEPTH];
  logic             exp_erasure [DEPTH];
  logic [BYTES_W-1:0] exp_bytes [DEPTH];
  logic [  GAP_W-1:0] gap;

  assign held = wr_ptr - rd_ptr;

  always_ff @(posedge clk) begin
    if (!started) begin
      gap <= GAP_W'(RE_CYCLES);
    end else if (res_valid) begin
      gap <= GAP_W'(1);
    end else if (gap != GAP_W'(RE_CYCLES)) begin
      gap <= gap + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      exp_tag[wr_ptr[PTR_W-1:0]] <= res_tag;
      exp_last[wr_ptr[PTR_W-1:0]] <= res_last;
      exp_flag[wr_ptr[PTR_W-1:0]] <= res_error || res_erasure;
      exp_erasure[wr_ptr[PTR_W-1:0]] <= res_erasure;
      exp_bytes[wr_ptr[PTR_W-1:0]] <= re_bytes(res_layers, res_modulation);
    end
  end

  // SOURCE RULES
  always_comb begin
    if (!started) assume (!rst_n);
    if (res_valid) begin
      assume (!reset);
      assume (gap == GAP_W'(RE_CYCLES));
      assume (held < (PTR_W + 1)'(DEPTH));
      assume (res_layers != '0 && res_layers <= LAYER_W'(MAX_LAYERS));
    end
    for (int first = 0; first < MAX_LAYERS; first++) begin
      for (int other = first + 1; other < MAX_LAYERS; other++) begin
        assume (res_perm[3*first+:3] != res_perm[3*other+:3]);
      end
    end
  end

  // OUTPUT TRACKING
  logic               handshake;
  logic               closing;
  logic               second;  // the next beat of the head RE is its second
  logic               head_two;
  logic               head_end;
  logic               job_open;
  logic               job_flag;  // flags of the open job's REs already out
  logic [  TAG_W-1:0] open_tag;
  logic               closed;  // the closing beat left
  logic [BYTES_W-1:0] head_bytes;
  logic [BYTES_W-1:0] beat_bytes;
  logic [AXIS_KEEP_W-1:0] exp_keep;
  logic [ID_W-1:0]    exp_byte;
  logic               exp_tlast;
  logic               exp_error;

  assign handshake = m_llr_tvalid && m_llr_tready;
  assign closing = m_llr_tkeep == '0;
  assign head_bytes = exp_bytes[rd_ptr[PTR_W-1:0]];
  assign head_two = head_bytes > BYTES_W'(AXIS_KEEP_W);
  assign head_end = !head_two || second;
  assign beat_bytes = second ? head_bytes - BYTES_W'(AXIS_KEEP_W) : head_bytes;
  assign exp_byte = exp_erasure[rd_ptr[PTR_W-1:0]] ? '0 : out_id;
  assign exp_tlast = head_end && exp_last[rd_ptr[PTR_W-1:0]];
  assign exp_error = exp_flag[rd_ptr[PTR_W-1:0]] || (exp_tlast && job_flag);

  always_comb begin
    for (int index = 0; index < AXIS_KEEP_W; index++) begin
      exp_keep[index] = BYTES_W'(index) < beat_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      in_id <= '0;
      out_id <= '0;
      second <= 1'b0;
      job_open <= 1'b0;
      job_flag <= 1'b0;
      open_tag <= '0;
      closed <= 1'b0;
    end else begin
      if (res_valid) begin
        wr_ptr <= wr_ptr + 1'b1;
        in_id <= in_id + 1'b1;
      end
      if (handshake && closing) begin
        closed <= 1'b1;
        job_open <= 1'b0;
      end else if (handshake) begin
        job_open <= !m_llr_tlast;
        open_tag <= m_llr_tuser[TAG_W-1:0];
        second <= !head_end;
        if (head_end) begin
          rd_ptr <= rd_ptr + 1'b1;
          out_id <= out_id + 1'b1;
          job_flag <= exp_tlast ? 1'b0 : job_flag || exp_flag[rd_ptr[PTR_W-1:0]];
        end
      end
    end
  end

  // ORDER AND FRAMING
  always_comb begin
    if (checking && m_llr_tvalid && !closing) begin
      assert (held != '0);
      assert (!closed);
    end
    if (checking && handshake && !closing) begin
      assert (m_llr_tuser[TAG_W-1:0] == exp_tag[rd_ptr[PTR_W-1:0]]);
      assert (m_llr_tdata[ID_W-1:0] == exp_byte);
      assert (m_llr_tkeep == exp_keep);
      assert (m_llr_tlast == exp_tlast);
      assert (m_llr_tuser[TAG_W] == exp_error);
    end
    if (checking && handshake && closing) begin
      assert (ctl.drain_req);
      assert (job_open);
      assert (!closed);
      assert (m_llr_tlast);
      assert (m_llr_tuser == {1'b1, open_tag});
    end
  end

  // CREDITS AND EVENTS
  logic re_end;

  assign re_end = handshake && !closing && head_end;

  always_comb begin
    if (checking) begin
      assert (credit.give == re_end);
      assert (evt.re_out == re_end);
      assert (job.advance == (re_end && exp_tlast));
      assert (evt.job_done == job.advance);
    end
  end

  // STABLE BEAT
  logic                   stall_q;
  logic [ID_W-1:0]        byte_q;
  logic [AXIS_KEEP_W-1:0] keep_q;
  logic                   last_q;
  logic [    TUSER_W-1:0] user_q;

  always_ff @(posedge clk) begin
    stall_q <= checking && m_llr_tvalid && !m_llr_tready;
    byte_q  <= m_llr_tdata[ID_W-1:0];
    keep_q  <= m_llr_tkeep;
    last_q  <= m_llr_tlast;
    user_q  <= m_llr_tuser;
  end

  always_comb begin
    if (checking && stall_q) begin
      assert (m_llr_tvalid);
      assert (m_llr_tdata[ID_W-1:0] == byte_q);
      assert (m_llr_tkeep == keep_q);
      assert (m_llr_tlast == last_q);
      assert (m_llr_tuser == user_q);
    end
  end

  // PROGRESS
  // Both counters run only while the sink is ready, and the RE counter also stops in a drain.
  logic [STALL_W-1:0] wait_count;
  logic [STALL_W-1:0] drain_count;

  always_ff @(posedge clk) begin
    if (reset || !m_llr_tready || ctl.drain_req || held == '0 || credit.give) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
    if (reset || !m_llr_tready || !ctl.drain_req || ctl.drain_done) begin
      drain_count <= '0;
    end else begin
      drain_count <= drain_count + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      assert (wait_count < STALL_W'(PROGRESS_BOUND));
      assert (drain_count < STALL_W'(DRAIN_BOUND));
      if (ctl.drain_done) assert (!m_llr_tvalid);
    end
  end

  function automatic logic [BYTES_W-1:0] re_bytes(input logic [LAYER_W-1:0] layers, input mod_e modulation);
    case (modulation)
      MOD_QPSK:  return BYTES_W'(layers) << 1;
      MOD_QAM16: return BYTES_W'(layers) << 2;
      MOD_QAM64: return (BYTES_W'(layers) << 2) + (BYTES_W'(layers) << 1);
      default:   return BYTES_W'(layers) << 3;
    endcase
  endfunction

  // COVERS
  always_comb begin
    if (checking) begin
      cover (re_end && exp_tlast && !exp_error);
      cover (re_end && exp_tlast && exp_error && !exp_flag[rd_ptr[PTR_W-1:0]]);
      cover (handshake && !closing && second);
      cover (handshake && !closing && exp_erasure[rd_ptr[PTR_W-1:0]]);
      cover (m_llr_tvalid && !m_llr_tready && held == (PTR_W + 1)'(DEPTH));
      cover (handshake && closing);
      cover (ctl.drain_done && !job_open);
      cover (out_id == ID_W'(DEPTH + 1) && re_end);
    end
  end

endmodule
