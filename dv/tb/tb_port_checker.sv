module tb_port_checker #(
  parameter int ITER_EN = 0
) (
  input logic         clk,
  input logic         rst_n,
  input logic         s_axil_awvalid,
  input logic         s_axil_awready,
  input logic         s_axil_wvalid,
  input logic         s_axil_wready,
  input logic         s_axil_bvalid,
  input logic         s_axil_bready,
  input logic [1:0]   s_axil_bresp,
  input logic         s_axil_arvalid,
  input logic         s_axil_arready,
  input logic         s_axil_rvalid,
  input logic         s_axil_rready,
  input logic [31:0]  s_axil_rdata,
  input logic [1:0]   s_axil_rresp,
  input logic         s_ch_tvalid,
  input logic         s_ch_tready,
  input logic         s_re_tvalid,
  input logic         s_re_tready,
  input logic         s_apr_tvalid,
  input logic         s_apr_tready,
  input logic         m_llr_tvalid,
  input logic         m_llr_tready,
  input logic [255:0] m_llr_tdata,
  input logic [31:0]  m_llr_tkeep,
  input logic         m_llr_tlast,
  input logic [8:0]   m_llr_tuser,
  input logic         irq
);
  import tb_pkg::fail;

  int aw_pending;  // accepted write addresses without a response
  int w_pending;
  int ar_pending;

  // OUTSTANDING TRANSFERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 0;
      w_pending <= 0;
      ar_pending <= 0;
    end else begin
      aw_pending <= aw_pending + int'(s_axil_awvalid && s_axil_awready) - int'(s_axil_bvalid && s_axil_bready);
      w_pending <= w_pending + int'(s_axil_wvalid && s_axil_wready) - int'(s_axil_bvalid && s_axil_bready);
      ar_pending <= ar_pending + int'(s_axil_arvalid && s_axil_arready) - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // RESET
  // The block registers rst_n once, so the outputs stay low in the first cycle with rst_n high again as well.
  // Sequences rather than a flop mark that cycle, so the checks do not depend on the random start of this
  // instance.
  assert_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ch_tready && !s_re_tready && !s_apr_tready && !s_axil_awready
                   && !s_axil_wready && !s_axil_arready)
  else fail("a ready is high while rst_n is low");

  assert_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !s_ch_tready && !s_re_tready && !s_apr_tready
                   && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else fail("a ready is high in the first cycle with rst_n high after a reset");

  assert_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_llr_tvalid && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else fail("m_llr_tvalid, bvalid, rvalid or irq is high while rst_n is low");

  assert_valid_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !m_llr_tvalid && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else fail("m_llr_tvalid, bvalid, rvalid or irq is high in the first cycle with rst_n high after a reset");

  // SOURCES
  // A source keeps a beat that is not taken until rst_n falls. Ingress sees the beat go a cycle before its
  // own reset, so this rule is checked here, against rst_n itself. The check samples at the falling edge,
  // because the sources withdraw their beats at the rising edge that drives rst_n low, and it is a plain
  // check rather than a property, so that the random start of the held flags is never compared.
  logic ch_held;
  logic re_held;
  logic apr_held;

  always_ff @(negedge clk) begin
    if (rst_n && ((ch_held && !s_ch_tvalid) || (re_held && !s_re_tvalid) || (apr_held && !s_apr_tvalid)))
      fail("a source withdrew a beat before it was taken");
    ch_held  <= rst_n && s_ch_tvalid && !s_ch_tready;
    re_held  <= rst_n && s_re_tvalid && !s_re_tready;
    apr_held <= rst_n && s_apr_tvalid && !s_apr_tready;
  end

  assert_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({m_llr_tvalid, s_ch_tready, s_re_tready, s_apr_tready, s_axil_awready, s_axil_wready,
                                s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}))
  else fail("a handshake output or irq is unknown");

  // M_LLR SOURCE RULES
  assert_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(m_llr_tdata) && $stable(m_llr_tkeep)
                   && $stable(m_llr_tlast) && $stable(m_llr_tuser))
  else fail("m_llr beat changed or was withdrawn before it was taken");

  assert_llr_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_llr_tvalid |-> !$isunknown({m_llr_tkeep, m_llr_tlast, m_llr_tuser}))
  else fail("m_llr control fields unknown on a valid beat");

  // AXI4-LITE RESPONSES
  assert_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else fail("write response changed or was withdrawn before it was taken");

  assert_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else fail("read data changed or was withdrawn before it was taken");

  assert_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_pending > 0 && w_pending > 0)
  else fail("write response without an accepted address and data");

  assert_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_pending > 0)
  else fail("read data without an accepted address");

  assert_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10})
  else fail("write response other than OKAY or SLVERR");

  assert_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10})
  else fail("read response other than OKAY or SLVERR");

  assert_slverr_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == '0)
  else fail("a SLVERR read returned data other than 0");

  // A PRIORI STREAM
  if (ITER_EN == 0) begin : g_no_iter
    assert_apr_ready_low :
    assert property (@(posedge clk) !s_apr_tready)
    else fail("s_apr_tready high in a build without the iterative pass");
  end

  // COVER
  cover_llr_held : cover property (@(posedge clk) disable iff (!rst_n) m_llr_tvalid && !m_llr_tready [* 10]);
  cover_two_beat_re : cover property (@(posedge clk) disable iff (!rst_n) m_llr_tvalid && m_llr_tkeep[31]);
  cover_closing_beat : cover property (@(posedge clk) disable iff (!rst_n)
                                       m_llr_tvalid && m_llr_tlast && m_llr_tkeep == '0);
endmodule
