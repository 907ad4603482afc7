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
    parameter int JOBS_AHEAD = 4,
    parameter int FIFO_DEPTH = (RUN_RES_P > 4) ? 4 : 2,  // below RUN_RES_P
    parameter int RUN_DEPTH = 2,
    parameter int PIPE_LAT = 2  // stands in for ROT_LAT + KB_LAT + LLR_LAT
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

  logic              s_re_tready;
  logic              re_in;
  logic              early_last;
  logic              late_last;
  logic [SLOT_W:0]   job_seq;
  wait_e             waiting;
  logic [SLOT_W-1:0] job_slot;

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

  logic [PTR_W:0]        adm_wr;
  logic [PTR_W:0]        adm_rd;
  logic                  adm_erasure [SLOTS];
  logic [BYTES_W-1:0]    adm_bytes   [SLOTS];

  assign out_job = jobs_out[AHEAD_W-1:0];
  assign handshake = m_llr_tvalid && m_llr_tready;
  assign head_bytes = adm_bytes[adm_rd[PTR_W-1:0]];
  assign head_two = head_bytes > BYTES_W'(AXIS_KEEP_W);
  assign head_end = !head_two || second;
  assign head_erasure = adm_erasure[adm_rd[PTR_W-1:0]];
  assign re_end = handshake && head_end;

  always_ff @(posedge clk) begin
    if (re.valid) begin
      adm_erasure[adm_wr[PTR_W-1:0]] <= re.sb.erasure;
      adm_bytes[adm_wr[PTR_W-1:0]] <= re_bytes(re.sb.layers, re.sb.modulation);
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

  // COVERS
  always_comb begin
    if (checking) begin
      cover (re_end && m_llr_tlast);
      cover (handshake && head_two && second);
      cover (m_llr_tvalid && !m_llr_tready);
    end
  end

endmodule
