module tb_top;
  import tb_pkg::*;

  parameter int LR_EN = 0;
  parameter int ITER_EN = 0;
  parameter int NUM_PRB = 273;
  parameter int JOB_DEPTH = 512;

  logic clk = 1'b0;

  always #1.356 clk = ~clk;  // 368.64 MHz

  tb_sys_if sys_if (.clk(clk));
  tb_axil_if axil_if (.clk(clk));
  tb_axis_if ch_if (.clk(clk));
  tb_axis_if re_if (.clk(clk));
  tb_axis_if apr_if (.clk(clk));
  tb_axis_if llr_if (.clk(clk));

  // DESIGN
  // The design keeps its own PRB count and table depth, so that the tests compare its defaults with the
  // sizes of the interface note held here.
  tgl_top #(
    .LR_EN  (LR_EN),
    .ITER_EN(ITER_EN)
  ) dut (
    .clk(clk),
    .rst_n(sys_if.rst_n),
    .s_axil_awvalid(axil_if.awvalid),
    .s_axil_awready(axil_if.awready),
    .s_axil_awaddr(axil_if.awaddr),
    .s_axil_awprot(axil_if.awprot),
    .s_axil_wvalid(axil_if.wvalid),
    .s_axil_wready(axil_if.wready),
    .s_axil_wdata(axil_if.wdata),
    .s_axil_wstrb(axil_if.wstrb),
    .s_axil_bvalid(axil_if.bvalid),
    .s_axil_bready(axil_if.bready),
    .s_axil_bresp(axil_if.bresp),
    .s_axil_arvalid(axil_if.arvalid),
    .s_axil_arready(axil_if.arready),
    .s_axil_araddr(axil_if.araddr),
    .s_axil_arprot(axil_if.arprot),
    .s_axil_rvalid(axil_if.rvalid),
    .s_axil_rready(axil_if.rready),
    .s_axil_rdata(axil_if.rdata),
    .s_axil_rresp(axil_if.rresp),
    .s_ch_tvalid(ch_if.tvalid),
    .s_ch_tready(ch_if.tready),
    .s_ch_tdata(ch_if.tdata),
    .s_ch_tlast(ch_if.tlast),
    .s_re_tvalid(re_if.tvalid),
    .s_re_tready(re_if.tready),
    .s_re_tdata(re_if.tdata),
    .s_re_tlast(re_if.tlast),
    .s_apr_tvalid(apr_if.tvalid),
    .s_apr_tready(apr_if.tready),
    .s_apr_tdata(apr_if.tdata),
    .s_apr_tlast(apr_if.tlast),
    .m_llr_tvalid(llr_if.tvalid),
    .m_llr_tready(llr_if.tready),
    .m_llr_tdata(llr_if.tdata),
    .m_llr_tkeep(llr_if.tkeep),
    .m_llr_tlast(llr_if.tlast),
    .m_llr_tuser(llr_if.tuser),
    .irq(sys_if.irq)
  );

  bind tgl_top tb_port_checker #(.ITER_EN(ITER_EN)) u_port_checker (.*);
  bind tgl_top tb_job_checker #(
    .ITER_EN(ITER_EN),
    .NUM_PRB(NUM_PRB_P),
    .JOB_DEPTH(JOB_DEPTH_P)
  ) u_job_checker (.*);

  // REDUCED CONTEXTS
  // Bound rather than connected by hierarchical names, which Verilator cannot take for interface
  // ports. The monitor checks only where LR_EN is set.
  bind tgl_top tb_prep_monitor #(.ENABLE(LR_EN)) u_prep_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .dp_reset(ctl.dp_reset),
    .mat(mat),
    .prep_in(prep_qr),
    .prep_out(prep),
    .extension_valid(1'b0),
    .extension('0),
    .checked(),
    .failed()
  );

  // SINGULAR VERDICTS
  // Taken at the falling edge, after the monitor has set them at the rising one.
  always @(negedge clk) begin
    if (dut.u_prep_monitor.verdict_valid)
      singular_verdict[int'(dut.u_prep_monitor.verdict_context)] = dut.u_prep_monitor.verdict_singular;
  end

  // CONTEXT PREPARATION TIME
  tb_prep_timer #(
    .LIMIT(TARGET_CTX_PREP)
  ) u_prep_timer (
    .clk(clk),
    .rst_n(sys_if.rst_n),
    .cycle(sys_if.cycle),
    .ch_tvalid(ch_if.tvalid),
    .ch_tready(ch_if.tready),
    .ch_tlast(ch_if.tlast),
    .dp_reset(dut.ctl.dp_reset),
    .flush(dut.ctl.flush),
    .ctx_ready(dut.evt.ctx_ready)
  );

  // CONTEXT STORE WRITE HOLDS
  tb_write_hold u_write_hold (
    .clk(clk),
    .rst_n(sys_if.rst_n),
    .dp_reset(dut.ctl.dp_reset),
    .prep_valid(dut.prep.valid),
    .prep_ready(dut.prep.ready),
    .prep_last(dut.prep.last)
  );

  // CYCLE COUNT AND WATCHDOG
  int watchdog_cycles = 20000;
  longint timeout_cycles = 2000000;

  initial begin
    sys_if.cycle = 0;
    sys_if.progress_cycle = 0;
  end

  always @(posedge clk) begin
    sys_if.cycle <= sys_if.cycle + 1;
    if ((ch_if.tvalid && ch_if.tready) || (re_if.tvalid && re_if.tready) || (llr_if.tvalid && llr_if.tready)
        || (axil_if.bvalid && axil_if.bready))
      sys_if.progress_cycle <= int'(sys_if.cycle);
    if (int'(sys_if.cycle) - sys_if.progress_cycle > watchdog_cycles) begin
      fail($sformatf("watchdog: no stream transfer or register write for %0d cycles", watchdog_cycles));
      $finish;
    end
    if (sys_if.cycle > timeout_cycles) begin
      fail($sformatf("test still running after %0d cycles", timeout_cycles));
      $finish;
    end
  end

  // POWER-UP
  // The reset registers of the units hold unknown values until the first clock edge loads rst_n, so
  // the assertions of the design start after that edge.
  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut);
  end

  // TEST
  initial begin
    string test_name;
    tb_env env;
    tb_tests tests;

    sys_if.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("timeout=%d", timeout_cycles));

    env = new(sys_if, axil_if, ch_if, re_if, apr_if, llr_if);
    env.lr_en = (LR_EN != 0);
    env.iter_en = (ITER_EN != 0);
    env.num_prb = NUM_PRB;
    env.job_depth = JOB_DEPTH;
    env.start();
    tests = new(env);
    tests.setup(test_name);
    env.power_up(tests.case_name(test_name));

    if (test_name == "") fail("no +test=NAME given");
    else tests.run(test_name);

    env.scoreboard.final_check();
    u_prep_timer.report(env.ch_matrix_period >= TARGET_MATRIX_INTERVAL);
    u_write_hold.report(tests.hold_figures);
    note($sformatf("sink: m_llr held for %0d cycles", env.sink.stall_cycles));
    note($sformatf("sources: %0d random idle cycles on s_ch, %0d on s_re", env.ch.random_gap_cycles,
                   env.re.random_gap_cycles));
    repeat (10) @(posedge clk);
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, error_count);
    $finish;
  end
endmodule
