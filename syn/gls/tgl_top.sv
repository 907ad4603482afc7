// Parameterized shell that lets the top-level testbench drive a synthesized netlist.
module tgl_top
  import tgl_pkg::*;
#(
  parameter bit LR_EN = 1'b1,
  parameter bit ITER_EN = 1'b1,
  parameter int NUM_PRB_P = NUM_PRB,
  parameter int JOB_DEPTH_P = JOB_DEPTH,
  parameter int RE_CREDITS_P = RE_CREDITS
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // REGISTERS
  input  logic                  s_axil_awvalid,
  output logic                  s_axil_awready,
  input  logic [AXIL_AW-1:0]    s_axil_awaddr,
  input  logic [2:0]            s_axil_awprot,
  input  logic                  s_axil_wvalid,
  output logic                  s_axil_wready,
  input  logic [AXIL_DW-1:0]    s_axil_wdata,
  input  logic [AXIL_DW/8-1:0]  s_axil_wstrb,
  output logic                  s_axil_bvalid,
  input  logic                  s_axil_bready,
  output logic [1:0]            s_axil_bresp,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  input  logic [AXIL_AW-1:0]    s_axil_araddr,
  input  logic [2:0]            s_axil_arprot,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,
  output logic [AXIL_DW-1:0]    s_axil_rdata,
  output logic [1:0]            s_axil_rresp,

  // CHANNEL MATRICES
  input  logic                  s_ch_tvalid,
  output logic                  s_ch_tready,
  input  logic [AXIS_W-1:0]     s_ch_tdata,
  input  logic                  s_ch_tlast,

  // RESOURCE ELEMENTS
  input  logic                  s_re_tvalid,
  output logic                  s_re_tready,
  input  logic [AXIS_W-1:0]     s_re_tdata,
  input  logic                  s_re_tlast,

  // A PRIORI LLRS
  input  logic                  s_apr_tvalid,
  output logic                  s_apr_tready,
  input  logic [AXIS_W-1:0]     s_apr_tdata,
  input  logic                  s_apr_tlast,

  // LLRS
  output logic                  m_llr_tvalid,
  input  logic                  m_llr_tready,
  output logic [AXIS_W-1:0]     m_llr_tdata,
  output logic [AXIS_KEEP_W-1:0] m_llr_tkeep,
  output logic                  m_llr_tlast,
  output logic [TUSER_W-1:0]    m_llr_tuser,

  output logic                  irq
);

  // NETLIST
  // The parameters are not passed on. The netlist was synthesized for one build, and the make rule
  // sets the same build on the testbench.
  tgl_top_gates u_gates (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_ch_tvalid(s_ch_tvalid),
    .s_ch_tready(s_ch_tready),
    .s_ch_tdata(s_ch_tdata),
    .s_ch_tlast(s_ch_tlast),
    .s_re_tvalid(s_re_tvalid),
    .s_re_tready(s_re_tready),
    .s_re_tdata(s_re_tdata),
    .s_re_tlast(s_re_tlast),
    .s_apr_tvalid(s_apr_tvalid),
    .s_apr_tready(s_apr_tready),
    .s_apr_tdata(s_apr_tdata),
    .s_apr_tlast(s_apr_tlast),
    .m_llr_tvalid(m_llr_tvalid),
    .m_llr_tready(m_llr_tready),
    .m_llr_tdata(m_llr_tdata),
    .m_llr_tkeep(m_llr_tkeep),
    .m_llr_tlast(m_llr_tlast),
    .m_llr_tuser(m_llr_tuser),
    .irq(irq)
  );

endmodule
