// Formal harness of the RE path from s_re to m_llr, with detection modelled as a fixed delay line.
module tgl_order_formal
  import tgl_pkg::*;
#(
    parameter int RE_CREDITS_P = 4,
    parameter int RUN_RES_P = 4,
    parameter int LOAD_LEAD_P = 2,
    parameter int JOB_DEPTH_P = 4,
    parameter int NUM_PRB = 4,
    parameter int MAX_PRB_COUNT = 1,
    parameter int MAX_JOB_SYMBOLS = 1,
    parameter int JOBS_AHEAD = 8,  // jobs from the oldest not yet out to the offered one
    parameter int FIFO_DEPTH = (RUN_RES_P > 4) ? 4 : 2,  // below RUN_RES_P
    parameter int RUN_DEPTH = 2,
    parameter int PIPE_LAT = 2,  // stands in for ROT_LAT + KB_LAT + LLR_LAT
    parameter bit INDUCTION = 1'b1  // the invariants, which the cover and bmc tasks leave out
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_re_tvalid,
    input logic              s_re_tlast,
    input logic              job_valid,
    input job_desc_t         job_desc,
    input ctx_state_e        ctx_state,
    input logic [SLOT_W-1:0] ctx_owner,
    input logic              m_llr_tready
);

  localparam int RE_COUNT_W = $clog2(MAX_PRB_COUNT * RUN_RES_P * MAX_JOB_SYMBOLS + 1);
  localparam int AHEAD_W = $clog2(JOBS_AHEAD);
  localparam int DEPTH = RE_CREDITS_P + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int SLOTS = 2 ** PTR_W;
  localparam int ID_W = PTR_W + 2;
  localparam int BYTES_W = $clog2(MAX_LAYERS * 8 + 1);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  logic checking;

  assign checking = started && rst_n;

  // UNITS
  tgl_job_if    job ();
  tgl_job_if    egress_job ();
  tgl_ctx_re_if ctx ();
  tgl_re_if     re ();
  tgl_res_if    res ();
  tgl_credit_if credit ();
  tgl_ctl_if    ctl ();
  tgl_evt_if    evt ();
  tgl_rsc_if    rsc ();
  tgl_iter_res_if rescored ();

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
  assign ctl.dp_reset = 1'b0;
  assign ctl.flush = 1'b0;
  assign ctl.drain_req = 1'b0;
  assign egress_job.valid = 1'b1;
  assign egress_job.slot = '0;
  assign egress_job.desc = '0;
  assign rsc.ready = 1'b0;
  assign rsc.done = 1'b0;
  assign rescored.valid = 1'b0;
  assign rescored.sb = '0;
  assign rescored.perm = '0;
  assign rescored.llr = '0;
  assign rescored.job_error = 1'b0;

  tgl_ingress_re #(
      .RE_CREDITS_P(RE_CREDITS_P),
      .RUN_RES_P   (RUN_RES_P),
      .LOAD_LEAD_P (LOAD_LEAD_P),
      .FIFO_DEPTH  (FIFO_DEPTH),
      .RUN_DEPTH   (RUN_DEPTH)
  ) u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_reset   (1'b0),
      .flush      (1'b0),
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

  logic                   m_llr_tvalid;
  logic [     AXIS_W-1:0] m_llr_tdata;
  logic [AXIS_KEEP_W-1:0] m_llr_tkeep;
  logic                   m_llr_tlast;
  logic [    TUSER_W-1:0] m_llr_tuser;

  tgl_egress #(
      .RE_CREDITS_P(RE_CREDITS_P),
      .JOB_DEPTH_P (JOB_DEPTH_P)
  ) u_egress (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl),
      .res         (res),
      .rescored    (rescored),
      .credit      (credit),
      .job         (egress_job),
      .evt         (evt),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tkeep (m_llr_tkeep),
      .m_llr_tlast (m_llr_tlast),
      .m_llr_tuser (m_llr_tuser)
  );

  // DETECTION PIPELINE
  // Each admitted RE comes out PIPE_LAT cycles later with its sideband, and with its admission
  // number in every LLR byte so that each output beat names its RE.
  logic   [    ID_W-1:0] admit_id;
  logic   [PIPE_LAT-1:0] pipe_valid;
  re_sb_t                pipe_sb    [PIPE_LAT];
  logic   [    ID_W-1:0] pipe_id    [PIPE_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      admit_id <= '0;
    end else begin
      pipe_valid <= {pipe_valid[PIPE_LAT-2:0], re.valid};
      if (re.valid) admit_id <= admit_id + 1'b1;
    end
    pipe_sb[0] <= re.sb;
    pipe_id[0] <= admit_id;
    for (int stage = 1; stage < PIPE_LAT; stage++) begin
      pipe_sb[stage] <= pipe_sb[stage-1];
      pipe_id[stage] <= pipe_id[stage-1];
    end
  end

  always_comb begin
    res.valid = pipe_valid[PIPE_LAT-1];
    res.sb = pipe_sb[PIPE_LAT-1];
    res.perm = PERM_W'(24'o76543210);
    res.llr = {(MAX_LAYERS * 8) {LLR_W'(pipe_id[PIPE_LAT-1])}};
  end

  // JOB SOURCE
  logic      offer_q;
  job_desc_t desc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
      assume (job_desc.layers != '0 && job_desc.layers <= LAYER_W'(MAX_LAYERS));
    end
  end

  // EXPECTED JOBS
  logic [SLOT_W-1:0]     job_exp_slot  [JOBS_AHEAD];
  logic [TAG_W-1:0]      job_exp_tag   [JOBS_AHEAD];
  logic [RE_COUNT_W-1:0] job_exp_count [JOBS_AHEAD];
  logic [LAYER_W-1:0]    job_exp_layers[JOBS_AHEAD];
  mod_e                  job_exp_mod   [JOBS_AHEAD];
  logic [AHEAD_W:0]      jobs_wr;
  logic [AHEAD_W:0]      jobs_in;  // jobs whose last RE was admitted
  logic [AHEAD_W:0]      jobs_out;  // jobs whose last beat left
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

  always_ff @(posedge clk) begin
    if (job_enter) begin
      job_exp_slot[jobs_wr[AHEAD_W-1:0]] <= job_slot;
      job_exp_tag[jobs_wr[AHEAD_W-1:0]] <= job_desc.tag;
      job_exp_count[jobs_wr[AHEAD_W-1:0]] <= job_count;
      job_exp_layers[jobs_wr[AHEAD_W-1:0]] <= job_desc.layers;
      job_exp_mod[jobs_wr[AHEAD_W-1:0]] <= job_desc.modulation;
    end
  end

  // ADMISSION
  logic [AHEAD_W-1:0]    in_job;
  logic [RE_IDX_W-1:0]   exp_index;

  assign in_job = jobs_in[AHEAD_W-1:0];

  always_comb begin
    if (checking && re.valid) begin
      assert (jobs_wr != jobs_in);
      assert (re.sb.slot == job_exp_slot[in_job]);
      assert (re.sb.tag == job_exp_tag[in_job]);
      assert (re.sb.re_index == exp_index);
      assert (re.sb.last_of_job == (exp_index == RE_IDX_W'(job_exp_count[in_job] - 1'b1)));
      assert (re.sb.layers == job_exp_layers[in_job]);
      assert (re.sb.modulation == job_exp_mod[in_job]);
    end
  end

  // OUTPUT
  logic [AHEAD_W-1:0]    out_job;
  logic [RE_COUNT_W-1:0] out_count;  // REs of the open job already out
  logic [ID_W-1:0]       out_id;
  logic                  second;
  logic                  handshake;
  logic                  head_two;
  logic                  head_end;
  logic                  re_end;
  logic                  head_erasure;
  logic [BYTES_W-1:0]    head_bytes;
  logic [BYTES_W-1:0]    beat_bytes;
  logic [AXIS_KEEP_W-1:0] exp_keep;

  logic [PTR_W:0]        adm_wr;
  logic [PTR_W:0]        adm_rd;
  logic                  adm_erasure [SLOTS];
  logic [BYTES_W-1:0]    adm_bytes   [SLOTS];
  logic [LAYER_W-1:0]    adm_layers  [SLOTS];
  logic [AHEAD_W:0]      adm_job     [SLOTS];
  logic [RE_IDX_W-1:0]   adm_index   [SLOTS];

  assign out_job = jobs_out[AHEAD_W-1:0];
  assign handshake = m_llr_tvalid && m_llr_tready;
  assign head_bytes = adm_bytes[adm_rd[PTR_W-1:0]];
  assign head_two = head_bytes > BYTES_W'(AXIS_KEEP_W);
  assign head_end = !head_two || second;
  assign head_erasure = adm_erasure[adm_rd[PTR_W-1:0]];
  assign re_end = handshake && head_end;
  assign beat_bytes = second ? head_bytes - BYTES_W'(AXIS_KEEP_W) : head_bytes;

  always_comb begin
    for (int index = 0; index < AXIS_KEEP_W; index++) begin
      exp_keep[index] = BYTES_W'(index) < beat_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (re.valid) begin
      adm_erasure[adm_wr[PTR_W-1:0]] <= re.sb.erasure;
      adm_bytes[adm_wr[PTR_W-1:0]] <= re_bytes(job_exp_layers[in_job], job_exp_mod[in_job]);
      adm_layers[adm_wr[PTR_W-1:0]] <= job_exp_layers[in_job];
      adm_job[adm_wr[PTR_W-1:0]] <= jobs_in;
      adm_index[adm_wr[PTR_W-1:0]] <= exp_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_wr <= '0;
      jobs_in <= '0;
      jobs_out <= '0;
      exp_index <= '0;
      adm_wr <= '0;
      adm_rd <= '0;
      out_id <= '0;
      out_count <= '0;
      second <= 1'b0;
    end else begin
      if (job_enter) jobs_wr <= jobs_wr + 1'b1;
      if (re.valid) begin
        adm_wr <= adm_wr + 1'b1;
        if (re.sb.last_of_job) begin
          jobs_in <= jobs_in + 1'b1;
          exp_index <= '0;
        end else begin
          exp_index <= exp_index + 1'b1;
        end
      end
      if (handshake) second <= !head_end;
      if (re_end) begin
        adm_rd <= adm_rd + 1'b1;
        out_id <= out_id + 1'b1;
        if (m_llr_tlast) begin
          jobs_out <= jobs_out + 1'b1;
          out_count <= '0;
        end else begin
          out_count <= out_count + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (checking && handshake) begin
      assert (adm_wr != adm_rd);
      assert (jobs_in != jobs_out || jobs_wr != jobs_out);
      assert (m_llr_tuser[TAG_W-1:0] == job_exp_tag[out_job]);
      assert (m_llr_tdata[ID_W-1:0] == (head_erasure ? '0 : out_id));
      assert (m_llr_tkeep == exp_keep);
      assert (m_llr_tlast == (head_end && out_count == job_exp_count[out_job] - 1'b1));
    end
    if (checking) begin
      assert ((PTR_W + 1)'(adm_wr - adm_rd) <= (PTR_W + 1)'(RE_CREDITS_P));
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

  // ORDER INVARIANTS
  // Induction needs every place of an RE tied to the reference, in RE order. Up to admission the
  // places are walked by tgl_ingress_links, as in the ingress harness. After admission the walk
  // below visits the output register, the hold register, the buffer read in flight, the result
  // buffer, the input register of egress and the detection pipeline, each tied to its admission slot.
  if (INDUCTION) begin : g_links
    localparam int RUNS_MAX = MAX_PRB_COUNT * MAX_JOB_SYMBOLS;
    localparam int BUF_PTR_W = $clog2(RE_CREDITS_P);  // result buffer slots of egress

    logic [AHEAD_W:0] jobs_held;

    assign jobs_held = jobs_wr - jobs_out;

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
        .exp_slot   (job_exp_slot),
        .exp_tag    (job_exp_tag),
        .exp_count  (job_exp_count),
        .exp_layers (job_exp_layers),
        .exp_mod    (job_exp_mod),
        .jobs_first (jobs_out),
        .jobs_wr    (jobs_wr),
        .admit_job  (jobs_in),
        .admit_index(exp_index)
    );

    // Reference jobs
    always_comb begin
      if (checking) begin
        assert (jobs_held <= (AHEAD_W + 1)'(JOBS_AHEAD));
        assert ((AHEAD_W + 1)'(jobs_in - jobs_out) <= jobs_held);
        for (int offset = 0; offset < JOBS_AHEAD; offset++) begin
          logic [AHEAD_W-1:0] entry;
          entry = out_job + AHEAD_W'(offset);
          if ((AHEAD_W + 1)'(offset) < jobs_held) begin
            assert (job_exp_count[entry] != '0 && job_exp_count[entry] % RE_COUNT_W'(RUN_RES_P) == '0);
            assert (job_exp_count[entry] <= RE_COUNT_W'(RUNS_MAX * RUN_RES_P));
            assert (job_exp_layers[entry] != '0 && job_exp_layers[entry] <= LAYER_W'(MAX_LAYERS));
          end
        end
      end
    end

    // After admission
    localparam logic [1:0] DRAIN_IDLE = 2'd0;  // code of the idle drain state of egress

    logic [PTR_W:0]     held;
    logic [PTR_W:0]     piped;  // REs in the detection pipeline
    logic [PTR_W:0]     buffered;
    logic [PTR_W:0]     staged;  // REs past the buffer and not yet out
    logic               out_last;  // the output register holds the last beat of the head RE

    assign held = adm_wr - adm_rd;
    assign buffered = (PTR_W + 1)'((BUF_PTR_W + 1)'(u_egress.write_ptr - u_egress.fetch_ptr));
    assign out_last = u_egress.m_llr_tvalid_q && !u_egress.beat_closing && u_egress.beat_re_end;
    assign staged = (PTR_W + 1)'(u_egress.fetch_return) + (PTR_W + 1)'(u_egress.hold_valid) + (PTR_W + 1)'(out_last);

    always_comb begin
      piped = '0;
      for (int stage = 0; stage < PIPE_LAT; stage++) piped = piped + (PTR_W + 1)'(pipe_valid[stage]);
    end

    function automatic logic [PTR_W-1:0] adm_slot(input logic [PTR_W:0] distance);
      return adm_rd[PTR_W-1:0] + distance[PTR_W-1:0];
    endfunction

    function automatic logic [ID_W-1:0] low_byte(input logic [PTR_W:0] distance);
      return adm_erasure[adm_slot(distance)] ? '0 : out_id + ID_W'(distance);
    endfunction

    function automatic logic [ID_W-1:0] high_byte(input logic [PTR_W:0] distance);
      logic [PTR_W-1:0] slot;
      slot = adm_slot(distance);
      return (adm_erasure[slot] || adm_bytes[slot] <= BYTES_W'(AXIS_KEEP_W)) ? '0 : out_id + ID_W'(distance);
    endfunction

    function automatic logic meta_matches(input logic [TAG_W-1:0] tag, input logic last,
                                          input logic [BYTES_W-1:0] bytes, input logic rescore,
                                          input logic [PTR_W:0] distance);
      logic [PTR_W-1:0] slot;
      slot = adm_slot(distance);
      return distance < held && tag == job_exp_tag[adm_job[slot][AHEAD_W-1:0]]
          && last == u_links.is_last(adm_job[slot], adm_index[slot]) && bytes == adm_bytes[slot] && !rescore;
    endfunction

    always_comb begin
      logic [AHEAD_W:0]    cursor_job;
      logic [RE_IDX_W-1:0] cursor_index;
      logic [PTR_W:0]      distance;

      if (checking) begin
        // Admitted REs in order, from the output to admission
        assert (held <= (PTR_W + 1)'(RE_CREDITS_P));
        assert ((PTR_W + 1)'(u_ingress.credits) + (PTR_W + 1)'(re.valid) + held == (PTR_W + 1)'(RE_CREDITS_P));
        assert (admit_id == out_id + ID_W'(held));
        cursor_job = jobs_out;
        cursor_index = RE_IDX_W'(out_count);
        for (int position = 0; position < RE_CREDITS_P; position++) begin
          logic [PTR_W-1:0] slot;
          slot = adm_slot((PTR_W + 1)'(position));
          if ((PTR_W + 1)'(position) < held) begin
            assert (adm_job[slot] == cursor_job && adm_index[slot] == cursor_index);
            assert (u_links.held_job(cursor_job) && cursor_index < RE_IDX_W'(job_exp_count[cursor_job[AHEAD_W-1:0]]));
            assert (adm_bytes[slot] == re_bytes(job_exp_layers[cursor_job[AHEAD_W-1:0]],
                                                job_exp_mod[cursor_job[AHEAD_W-1:0]]));
            assert (adm_layers[slot] == job_exp_layers[cursor_job[AHEAD_W-1:0]]);
            {cursor_job, cursor_index} = u_links.next_re(cursor_job, cursor_index,
                                                         u_links.is_last(cursor_job, cursor_index));
          end
        end
        assert (cursor_job == jobs_in && cursor_index == exp_index);

        // Egress pointers
        assert (held == staged + buffered + (PTR_W + 1)'(u_egress.pack_valid) + piped);
        assert (buffered <= (PTR_W + 1)'(RE_CREDITS_P));
        assert (u_egress.fetch_ptr == (BUF_PTR_W + 1)'(adm_rd + staged));
        assert (!(u_egress.fetch_return && u_egress.hold_valid));
        assert (u_egress.drain_state == DRAIN_IDLE);

        // Detection pipeline, newest at stage 0
        distance = held;
        for (int stage = 0; stage < PIPE_LAT; stage++) begin
          if (pipe_valid[stage]) begin
            logic [PTR_W-1:0] slot;
            distance = distance - 1'b1;
            slot = adm_slot(distance);
            assert (pipe_sb[stage].tag == job_exp_tag[adm_job[slot][AHEAD_W-1:0]]);
            assert (pipe_sb[stage].last_of_job == u_links.is_last(adm_job[slot], adm_index[slot]));
            assert (pipe_sb[stage].erasure == adm_erasure[slot]);
            assert (pipe_sb[stage].layers == adm_layers[slot]);
            assert (pipe_sb[stage].modulation == job_exp_mod[adm_job[slot][AHEAD_W-1:0]]);
            assert (pipe_id[stage] == out_id + ID_W'(distance));
          end
        end

        // Input register and result buffer
        if (u_egress.pack_valid) begin
          assert (meta_matches(u_egress.pack_meta.tag, u_egress.pack_meta.last_of_job, u_egress.pack_meta.bytes,
                               u_egress.pack_meta.rescore, staged + buffered));
          assert (u_egress.pack_data[ID_W-1:0] == low_byte(staged + buffered));
          assert (u_egress.pack_data[AXIS_W+:ID_W] == high_byte(staged + buffered));
        end
        for (int slot = 0; slot < RE_CREDITS_P; slot++) begin
          logic [PTR_W:0] place;
          place = (PTR_W + 1)'(BUF_PTR_W'(BUF_PTR_W'(slot) - u_egress.fetch_ptr[BUF_PTR_W-1:0]));
          if (place < buffered) begin
            assert (meta_matches(u_egress.meta_q[slot].tag, u_egress.meta_q[slot].last_of_job,
                                 u_egress.meta_q[slot].bytes, u_egress.meta_q[slot].rescore, staged + place));
            assert (u_egress.u_buffer.g_flops.mem[slot][ID_W-1:0] == low_byte(staged + place));
            assert (u_egress.u_buffer.g_flops.mem[slot][AXIS_W+:ID_W] == high_byte(staged + place));
          end
        end

        // Read in flight and hold register
        if (u_egress.fetch_return) begin
          assert (meta_matches(u_egress.fetch_meta.tag, u_egress.fetch_meta.last_of_job, u_egress.fetch_meta.bytes,
                               u_egress.fetch_meta.rescore, staged - 1'b1));
          assert (u_egress.buffer_rdata[ID_W-1:0] == low_byte(staged - 1'b1));
          assert (u_egress.buffer_rdata[AXIS_W+:ID_W] == high_byte(staged - 1'b1));
        end
        if (u_egress.hold_valid) begin
          assert (meta_matches(u_egress.hold_meta.tag, u_egress.hold_meta.last_of_job, u_egress.hold_meta.bytes,
                               u_egress.hold_meta.rescore, (PTR_W + 1)'(out_last)));
          assert (u_egress.hold_data[ID_W-1:0] == low_byte((PTR_W + 1)'(out_last)));
          assert (u_egress.hold_data[AXIS_W+:ID_W] == high_byte((PTR_W + 1)'(out_last)));
        end
        if (u_egress.hold_valid && u_egress.hold_second) begin
          assert (!out_last && head_two);
        end

        // Output register
        if (u_egress.m_llr_tvalid_q) begin
          assert (!u_egress.beat_closing && !u_egress.beat_rescore);
          assert (held != '0);
          assert (second == (u_egress.beat_re_end && head_two));
          assert (u_egress.beat_re_end || head_two);
          assert (u_egress.beat_re_end || (u_egress.hold_valid && u_egress.hold_second));
          assert (m_llr_tuser[TAG_W-1:0] == job_exp_tag[out_job]);
          assert (m_llr_tdata[ID_W-1:0] == (head_erasure ? '0 : out_id));
          assert (m_llr_tkeep == exp_keep);
          assert (m_llr_tlast == (head_end && out_count == job_exp_count[out_job] - 1'b1));
        end else begin
          assert (second == (u_egress.hold_valid && u_egress.hold_second));
        end
      end
    end
  end

  // JOB HAND-OVER
  logic [LAYER_W-1:0] head_layers;
  logic [LAYER_W-1:0] next_layers;  // layers of the RE admitted after the head
  logic [LAYER_W-1:0] out_layers;  // layers of the job whose last beat left last
  logic               out_any;

  assign head_layers = adm_layers[adm_rd[PTR_W-1:0]];
  assign next_layers = adm_layers[PTR_W'(adm_rd[PTR_W-1:0] + 1'b1)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_any <= 1'b0;
    end else if (re_end && m_llr_tlast) begin
      out_any <= 1'b1;
    end
    if (re_end && m_llr_tlast) out_layers <= head_layers;
  end

  // COVERS
  always_comb begin
    if (checking) begin
      cover (re_end && m_llr_tlast);
      cover (handshake && head_two && second);
      cover (m_llr_tvalid && !m_llr_tready);
      cover (re_end && m_llr_tlast && (PTR_W + 1)'(adm_wr - adm_rd) >= (PTR_W + 1)'(2)
             && next_layers != head_layers);
      cover (re_end && m_llr_tlast && out_any && head_layers != out_layers);
    end
  end

endmodule
