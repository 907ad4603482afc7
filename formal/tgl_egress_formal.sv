// Formal harness of egress with a free result source, a free sink and the soft reset sequence.
module tgl_egress_formal
  import tgl_pkg::*;
#(
    parameter int RE_CREDITS_P = 4,
    parameter int JOB_DEPTH_P = 4,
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

  localparam int DEPTH = RE_CREDITS_P;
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

  tgl_egress #(
      .RE_CREDITS_P(RE_CREDITS_P),
      .JOB_DEPTH_P (JOB_DEPTH_P)
  ) u_dut (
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

  // INDUCTION INVARIANTS
  // An RE held in egress sits in one place: the input register, the result buffer, the read in
  // flight, the hold register or, as its last beat, the output register. The checks below tie each
  // place to the reference entry of its RE, which makes the properties above k-inductive.
  localparam logic [1:0] DRAIN_IDLE = 2'd0;  // codes of the drain states of egress
  localparam logic [1:0] DRAIN_CLOSE = 2'd2;
  localparam logic [1:0] DRAIN_DONE = 2'd3;

  logic [PTR_W:0] buffered;
  logic [PTR_W:0] staged;  // REs past the buffer and not yet out
  logic           out_last;  // the output register holds the last beat of the head RE
  logic [PTR_W-1:0] hold_slot;
  logic [PTR_W-1:0] fetched_slot;
  logic [PTR_W-1:0] packed_slot;

  assign buffered = u_dut.write_ptr - u_dut.fetch_ptr;
  assign out_last = u_dut.m_llr_tvalid_q && !u_dut.beat_closing && u_dut.beat_re_end;
  assign staged = (PTR_W + 1)'(u_dut.fetch_return) + (PTR_W + 1)'(u_dut.hold_valid) + (PTR_W + 1)'(out_last);
  assign hold_slot = rd_ptr[PTR_W-1:0] + PTR_W'(out_last);
  assign fetched_slot = u_dut.fetch_ptr[PTR_W-1:0] - 1'b1;
  assign packed_slot = wr_ptr[PTR_W-1:0] - 1'b1;

  // Distance of a buffer slot past a base slot, modulo DEPTH
  function automatic logic [PTR_W-1:0] slot_distance(input logic [PTR_W-1:0] slot,
                                                     input logic [PTR_W-1:0] base);
    return slot - base;
  endfunction

  function automatic logic [ID_W-1:0] slot_id(input logic [PTR_W-1:0] slot);
    return out_id + ID_W'(slot_distance(slot, rd_ptr[PTR_W-1:0]));
  endfunction

  function automatic logic [ID_W-1:0] low_byte(input logic [PTR_W-1:0] slot);
    return exp_erasure[slot] ? '0 : slot_id(slot);
  endfunction

  function automatic logic [ID_W-1:0] high_byte(input logic [PTR_W-1:0] slot);
    return (exp_erasure[slot] || exp_bytes[slot] <= BYTES_W'(AXIS_KEEP_W)) ? '0 : slot_id(slot);
  endfunction

  function automatic logic meta_matches(input logic [TAG_W-1:0] tag, input logic flag, input logic end_flag,
                                        input logic last, input logic [BYTES_W-1:0] bytes,
                                        input logic rescore, input logic [PTR_W-1:0] slot);
    return tag == exp_tag[slot] && flag == exp_flag[slot] && !end_flag && last == exp_last[slot]
        && bytes == exp_bytes[slot] && !rescore;
  endfunction

  always_comb begin
    if (checking) begin
      assert (held <= (PTR_W + 1)'(DEPTH));
      assert (wr_ptr == in_id[PTR_W:0] && rd_ptr == out_id[PTR_W:0] && in_id - out_id == ID_W'(held));
      assert (wr_ptr == u_dut.write_ptr + (PTR_W + 1)'(u_dut.pack_valid));
      assert (u_dut.fetch_ptr - rd_ptr == staged);
      assert (!(u_dut.fetch_return && u_dut.hold_valid));
      assert (buffered <= (PTR_W + 1)'(DEPTH));

      // Input register and buffer
      if (u_dut.pack_valid) begin
        assert (meta_matches(u_dut.pack_meta.tag, u_dut.pack_meta.flag, u_dut.pack_meta.end_flag,
                             u_dut.pack_meta.last_of_job, u_dut.pack_meta.bytes, u_dut.pack_meta.rescore,
                             packed_slot));
        assert (u_dut.pack_data[ID_W-1:0] == low_byte(packed_slot));
        assert (u_dut.pack_data[AXIS_W+:ID_W] == high_byte(packed_slot));
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        if ((PTR_W + 1)'(slot_distance(PTR_W'(slot), rd_ptr[PTR_W-1:0])) < held) begin
          assert (exp_bytes[slot] != '0 && exp_bytes[slot] <= BYTES_W'(2 * AXIS_KEEP_W));
        end
        if ((PTR_W + 1)'(slot_distance(PTR_W'(slot), u_dut.fetch_ptr[PTR_W-1:0])) < buffered) begin
          assert (meta_matches(u_dut.meta_q[slot].tag, u_dut.meta_q[slot].flag, u_dut.meta_q[slot].end_flag,
                               u_dut.meta_q[slot].last_of_job, u_dut.meta_q[slot].bytes,
                               u_dut.meta_q[slot].rescore, PTR_W'(slot)));
          assert (u_dut.u_buffer.g_flops.mem[slot][ID_W-1:0] == low_byte(PTR_W'(slot)));
          assert (u_dut.u_buffer.g_flops.mem[slot][AXIS_W+:ID_W] == high_byte(PTR_W'(slot)));
        end
      end

      // Read in flight and hold register
      if (u_dut.fetch_return) begin
        assert (meta_matches(u_dut.fetch_meta.tag, u_dut.fetch_meta.flag, u_dut.fetch_meta.end_flag,
                             u_dut.fetch_meta.last_of_job, u_dut.fetch_meta.bytes, u_dut.fetch_meta.rescore,
                             fetched_slot));
        assert (u_dut.buffer_rdata[ID_W-1:0] == low_byte(fetched_slot));
        assert (u_dut.buffer_rdata[AXIS_W+:ID_W] == high_byte(fetched_slot));
      end
      if (u_dut.hold_valid) begin
        assert (meta_matches(u_dut.hold_meta.tag, u_dut.hold_meta.flag, u_dut.hold_meta.end_flag,
                             u_dut.hold_meta.last_of_job, u_dut.hold_meta.bytes, u_dut.hold_meta.rescore,
                             hold_slot));
        assert (u_dut.hold_data[ID_W-1:0] == low_byte(hold_slot));
        assert (u_dut.hold_data[AXIS_W+:ID_W] == high_byte(hold_slot));
      end
      if (u_dut.hold_valid && u_dut.hold_second) begin
        assert (!out_last && head_two);
      end

      // Output register
      if (u_dut.m_llr_tvalid_q && !u_dut.beat_closing) begin
        assert (second == (u_dut.beat_re_end && head_two));
        assert (u_dut.beat_re_end || head_two);
        assert (u_dut.beat_re_end || (u_dut.hold_valid && u_dut.hold_second));
        assert (!u_dut.beat_rescore);
        assert (!closing);
        assert (m_llr_tuser[TAG_W-1:0] == exp_tag[rd_ptr[PTR_W-1:0]]);
        assert (m_llr_tdata[ID_W-1:0] == exp_byte);
        assert (m_llr_tkeep == exp_keep);
        assert (m_llr_tlast == exp_tlast);
        assert (m_llr_tuser[TAG_W] == exp_error);
      end else begin
        assert (second == (u_dut.hold_valid && u_dut.hold_second));
      end
      if (out_last && exp_last[rd_ptr[PTR_W-1:0]]) begin
        assert (!u_dut.job_error);
      end else if (out_last) begin
        assert (u_dut.job_error == (job_flag || exp_flag[rd_ptr[PTR_W-1:0]]));
      end else begin
        assert (u_dut.job_error == job_flag);
      end
      assert (u_dut.job_open == job_open && u_dut.open_tag == open_tag);

      // Drain
      if (u_dut.drain_state != DRAIN_IDLE) assert (phase == PHASE_DRAIN);
      if (u_dut.m_llr_tvalid_q && u_dut.beat_closing) begin
        assert (u_dut.drain_state == DRAIN_CLOSE && job_open && closing);
        assert (m_llr_tlast && m_llr_tuser == {1'b1, open_tag});
      end
      if (u_dut.drain_state == DRAIN_CLOSE) assert (u_dut.m_llr_tvalid_q && u_dut.beat_closing);
      if (closed) assert (u_dut.drain_state == DRAIN_DONE);
      if (u_dut.drain_state == DRAIN_DONE) assert (!u_dut.m_llr_tvalid_q);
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
