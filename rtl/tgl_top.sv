// Tangelo-MIMO detector top level with flat ports.
module tgl_top
  import tgl_pkg::*;
#(
    parameter bit LR_EN = 1'b1,
    parameter bit ITER_EN = 1'b1,
    parameter int NUM_PRB_P = NUM_PRB,
    parameter int JOB_DEPTH_P = JOB_DEPTH,
    parameter int RE_CREDITS_P = RE_CREDITS
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // CHANNEL MATRICES
    input  logic              s_ch_tvalid,
    output logic              s_ch_tready,
    input  logic [AXIS_W-1:0] s_ch_tdata,
    input  logic              s_ch_tlast,

    // RESOURCE ELEMENTS
    input  logic              s_re_tvalid,
    output logic              s_re_tready,
    input  logic [AXIS_W-1:0] s_re_tdata,
    input  logic              s_re_tlast,

    // A PRIORI LLRS
    input  logic              s_apr_tvalid,
    output logic              s_apr_tready,
    input  logic [AXIS_W-1:0] s_apr_tdata,
    input  logic              s_apr_tlast,

    // LLRS
    output logic                   m_llr_tvalid,
    input  logic                   m_llr_tready,
    output logic [     AXIS_W-1:0] m_llr_tdata,
    output logic [AXIS_KEEP_W-1:0] m_llr_tkeep,
    output logic                   m_llr_tlast,
    output logic [    TUSER_W-1:0] m_llr_tuser,

    output logic irq
);

  localparam int JOB_CLIENTS = 3;
  localparam int CLIENT_CH = 0;
  localparam int CLIENT_RE = 1;
  localparam int CLIENT_EGRESS = 2;

  // PORT HANDSHAKES
  // The units leave reset a cycle after rst_n, so the readies, valids and irq that the block drives are
  // gated with rst_n itself, and no transfer takes place at the ports while rst_n is low. The incoming
  // valids and readies reach the units as they are, because masking them would drop a held valid under
  // a unit that is not yet in reset. A unit can then take a beat in the first cycle of rst_n that the
  // port did not give, and every unit is reset at the end of the next cycle.
  logic unit_awready;
  logic unit_wready;
  logic unit_bvalid;
  logic unit_arready;
  logic unit_rvalid;
  logic unit_irq;
  logic unit_ch_tready;
  logic unit_re_tready;
  logic unit_apr_tready;
  logic unit_llr_tvalid;

  assign s_axil_awready = unit_awready && rst_n;
  assign s_axil_wready = unit_wready && rst_n;
  assign s_axil_bvalid = unit_bvalid && rst_n;
  assign s_axil_arready = unit_arready && rst_n;
  assign s_axil_rvalid = unit_rvalid && rst_n;
  assign irq = unit_irq && rst_n;
  assign s_ch_tready = unit_ch_tready && rst_n;
  assign s_re_tready = unit_re_tready && rst_n;
  assign s_apr_tready = unit_apr_tready && rst_n;
  assign m_llr_tvalid = unit_llr_tvalid && rst_n;

  // UNIT CONNECTIONS
  tgl_job_if job[JOB_CLIENTS] ();
  tgl_ctl_if ctl ();
  tgl_evt_if evt ();
  tgl_rb_if rb ();
  tgl_mat_if mat ();
  tgl_prep_if prep_qr ();
  tgl_prep_if prep ();
  tgl_ctx_ch_if ctx_ch ();
  tgl_ctx_re_if ctx_re ();
  tgl_re_if re ();
  tgl_rot_ld_if rot_ld ();
  tgl_kb_ld_if kb_ld ();
  tgl_llr_ld_if llr_ld ();
  tgl_ctr_if ctr ();
  tgl_cand_if cand_list ();
  tgl_res_if res ();
  tgl_store_if store ();
  tgl_rel_if rel ();
  tgl_credit_if credit ();
  tgl_rsc_if rsc ();
  tgl_apr_if apr ();
  tgl_iter_res_if rescored ();

  // REGISTERS AND JOB TABLE
  logic regs_rst_n;

  tgl_reset_reg u_regs_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(regs_rst_n)
  );

  tgl_regs #(
      .LR_EN      (LR_EN),
      .ITER_EN    (ITER_EN),
      .NUM_PRB_P  (NUM_PRB_P),
      .JOB_DEPTH_P(JOB_DEPTH_P),
      .JOB_CLIENTS(JOB_CLIENTS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (regs_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(unit_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (unit_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (unit_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(unit_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (unit_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (unit_irq),
      .job           (job),
      .ctl           (ctl),
      .evt           (evt),
      .rb            (rb)
  );

  // INGRESS
  logic ingress_rst_n;

  tgl_reset_reg u_ingress_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(ingress_rst_n)
  );

  tgl_ingress #(
      .NUM_PRB_P   (NUM_PRB_P),
      .RE_CREDITS_P(RE_CREDITS_P),
      .ITER_EN     (ITER_EN)
  ) u_ingress (
      .clk         (clk),
      .rst_n       (ingress_rst_n),
      .s_ch_tvalid (s_ch_tvalid),
      .s_ch_tready (unit_ch_tready),
      .s_ch_tdata  (s_ch_tdata),
      .s_ch_tlast  (s_ch_tlast),
      .s_re_tvalid (s_re_tvalid),
      .s_re_tready (unit_re_tready),
      .s_re_tdata  (s_re_tdata),
      .s_re_tlast  (s_re_tlast),
      .s_apr_tvalid(s_apr_tvalid),
      .s_apr_tready(unit_apr_tready),
      .s_apr_tdata (s_apr_tdata),
      .s_apr_tlast (s_apr_tlast),
      .job_ch      (job[CLIENT_CH]),
      .job_re      (job[CLIENT_RE]),
      .mat         (mat),
      .ctx_ch      (ctx_ch),
      .ctx_re      (ctx_re),
      .re          (re),
      .credit      (credit),
      .rsc         (rsc),
      .apr         (apr),
      .ctl         (ctl),
      .evt         (evt)
  );

  // CONTEXT PREPARATION
  // The QR array has no datapath reset port of its own, so a soft reset reaches it through its reset.
  logic qrd_hard_rst_n;
  logic qrd_rst_n;

  tgl_reset_reg u_qrd_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(qrd_hard_rst_n)
  );

  assign qrd_rst_n = qrd_hard_rst_n && !ctl.dp_reset;

  tgl_qrd u_qrd (
      .clk  (clk),
      .rst_n(qrd_rst_n),
      .mat  (mat),
      .prep (prep_qr)
  );

  // LATTICE REDUCTION AND BOUNDS
  if (LR_EN) begin : g_lr
    tgl_prep_if prep_lll ();
    logic lll_rst_n;
    logic bounds_rst_n;

    tgl_reset_reg u_lll_reset (
        .clk       (clk),
        .rst_n     (rst_n),
        .unit_rst_n(lll_rst_n)
    );

    tgl_reset_reg u_bounds_reset (
        .clk       (clk),
        .rst_n     (rst_n),
        .unit_rst_n(bounds_rst_n)
    );

    tgl_lll u_lll (
        .clk     (clk),
        .rst_n   (lll_rst_n),
        .ctl     (ctl),
        .prep_in (prep_qr),
        .prep_out(prep_lll)
    );

    tgl_bounds u_bounds (
        .clk     (clk),
        .rst_n   (bounds_rst_n),
        .ctl     (ctl),
        .prep_in (prep_lll),
        .prep_out(prep)
    );
  end else begin : g_no_lr
    tgl_prep_pass u_prep_pass (
        .prep_in (prep_qr),
        .prep_out(prep)
    );
  end

  // CONTEXT STORE
  logic ctx_rst_n;

  tgl_reset_reg u_ctx_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(ctx_rst_n)
  );

  tgl_ctx #(
      .LR_EN  (int'(LR_EN)),
      .NUM_PRB(NUM_PRB_P)
  ) u_ctx (
      .clk   (clk),
      .rst_n (ctx_rst_n),
      .ctl   (ctl),
      .prep  (prep),
      .ch    (ctx_ch),
      .re    (ctx_re),
      .rot_ld(rot_ld),
      .kb_ld (kb_ld),
      .llr_ld(llr_ld),
      .rel   (rel),
      .rb    (rb),
      .evt   (evt)
  );

  // DETECTION
  logic rot_rst_n;
  logic kbest_rst_n;
  logic llr_rst_n;

  tgl_reset_reg u_rot_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(rot_rst_n)
  );

  tgl_reset_reg u_kbest_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(kbest_rst_n)
  );

  tgl_reset_reg u_llr_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(llr_rst_n)
  );

  tgl_rot u_rot (
      .clk   (clk),
      .rst_n (rot_rst_n),
      .ctl   (ctl),
      .re    (re),
      .rot_ld(rot_ld),
      .ctr   (ctr)
  );

  tgl_kbest u_kbest (
      .clk  (clk),
      .rst_n(kbest_rst_n),
      .ctl  (ctl),
      .ctr  (ctr),
      .ld   (kb_ld),
      .cand (cand_list)
  );

  tgl_llr #(
      .LR_EN  (LR_EN),
      .ITER_EN(ITER_EN)
  ) u_llr (
      .clk   (clk),
      .rst_n (llr_rst_n),
      .ctl   (ctl),
      .cand  (cand_list),
      .llr_ld(llr_ld),
      .res   (res),
      .rel   (rel),
      .store (store)
  );

  // ITERATIVE PASS
  if (ITER_EN) begin : g_iter
    logic iter_rst_n;

    tgl_reset_reg u_iter_reset (
        .clk       (clk),
        .rst_n     (rst_n),
        .unit_rst_n(iter_rst_n)
    );

    tgl_iter u_iter (
        .clk  (clk),
        .rst_n(iter_rst_n),
        .ctl  (ctl),
        .store(store),
        .rsc  (rsc),
        .apr  (apr),
        .res  (rescored)
    );
  end else begin : g_no_iter
    logic unused_iter;

    assign rsc.ready = 1'b0;
    assign rsc.done = 1'b0;
    assign apr.req_valid = 1'b0;
    assign apr.req_bytes = '0;
    assign apr.req_last = 1'b0;
    assign apr.rsp_ready = 1'b0;
    assign rescored.valid = 1'b0;
    assign rescored.sb = '0;
    assign rescored.perm = '0;
    assign rescored.llr = '0;
    assign rescored.job_error = 1'b0;
    assign unused_iter = ^{store.valid, store.sb, store.perm, store.scale, store.cand_valid, store.bits,
                           store.delta};
  end

  // EGRESS
  logic egress_rst_n;

  tgl_reset_reg u_egress_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(egress_rst_n)
  );

  tgl_egress #(
      .ITER_EN     (ITER_EN),
      .RE_CREDITS_P(RE_CREDITS_P),
      .JOB_DEPTH_P (JOB_DEPTH_P)
  ) u_egress (
      .clk         (clk),
      .rst_n       (egress_rst_n),
      .ctl         (ctl),
      .res         (res),
      .rescored    (rescored),
      .credit      (credit),
      .job         (job[CLIENT_EGRESS]),
      .evt         (evt),
      .m_llr_tvalid(unit_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tkeep (m_llr_tkeep),
      .m_llr_tlast (m_llr_tlast),
      .m_llr_tuser (m_llr_tuser)
  );

endmodule
