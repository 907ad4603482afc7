// Register file and job table test, addressed through the software register header.
module tb_regs;
  import tgl_pkg::*;
  import tb_regs_header_pkg::*;

  localparam int DEPTH = 512;
  localparam int CLIENTS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // AXI4-LITE
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        irq;

  tgl_job_if job[CLIENTS] ();
  tgl_ctl_if ctl ();
  tgl_evt_if evt ();
  tgl_rb_if  rb ();

  logic [CLIENTS-1:0] advance;
  logic [CLIENTS-1:0] client_valid;
  logic [TAG_W-1:0]   client_tag[CLIENTS];
  logic [SLOT_W-1:0]  client_slot[CLIENTS];
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign job[c].advance = advance[c];
    assign client_valid[c] = job[c].valid;
    assign client_tag[c] = job[c].desc.tag;
    assign client_slot[c] = job[c].slot;
  end

  tgl_regs #(
    .LR_EN      (1'b0),
    .ITER_EN    (1'b0),
    .JOB_DEPTH_P(DEPTH),
    .JOB_CLIENTS(CLIENTS)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(awvalid),
    .s_axil_awready(awready),
    .s_axil_awaddr (awaddr),
    .s_axil_wvalid (wvalid),
    .s_axil_wready (wready),
    .s_axil_wdata  (wdata),
    .s_axil_wstrb  (wstrb),
    .s_axil_bvalid (bvalid),
    .s_axil_bready (bready),
    .s_axil_bresp  (bresp),
    .s_axil_arvalid(arvalid),
    .s_axil_arready(arready),
    .s_axil_araddr (araddr),
    .s_axil_rvalid (rvalid),
    .s_axil_rready (rready),
    .s_axil_rdata  (rdata),
    .s_axil_rresp  (rresp),
    .irq           (irq),
    .job           (job),
    .ctl           (ctl),
    .evt           (evt),
    .rb            (rb)
  );

  int errors = 0;

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] expected);
    if (got !== expected) begin
      $error("%s: got %08h, expected %08h", what, got, expected);
      errors++;
    end
  endtask

  // HOST ACCESSES
  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    wvalid = 1'b1;
    wdata = data;
    wstrb = 4'hF;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    check($sformatf("write response at %03h", addr), 32'(resp), 32'd0);
  endtask

  task automatic read_expect(input string what, input logic [11:0] addr, input logic [31:0] mask,
                             input logic [31:0] expected);
    logic [31:0] data;
    logic [1:0] resp;
    read(addr, data, resp);
    check({what, " response"}, 32'(resp), 32'd0);
    check(what, data & mask, expected & mask);
  endtask

  // CONTEXT READBACK RESPONDER
  logic [31:0] rb_addr_seen;
  initial begin
    rb.ack = 1'b0;
    rb.data = '0;
    forever begin
      @(posedge clk);
      if (rb.req && !rb.ack) begin
        rb_addr_seen = rb.addr;
        repeat (5) @(posedge clk);
        @(negedge clk);
        rb.ack = 1'b1;
        rb.data = ~rb_addr_seen;
        @(negedge clk);
        rb.ack = 1'b0;
      end
    end
  end

  // EVENTS
  initial begin
    evt.re_in = 1'b0;
    evt.matrix_in = 1'b0;
    evt.re_early_last = 1'b0;
    evt.re_late_last = 1'b0;
    evt.ch_early_last = 1'b0;
    evt.ch_late_last = 1'b0;
    evt.apr_early_last = 1'b0;
    evt.apr_late_last = 1'b0;
    evt.ch_seq = '0;
    evt.ch_waiting = WAIT_NONE;
    evt.re_seq = '0;
    evt.re_waiting = WAIT_NONE;
    evt.apr_waiting = 1'b0;
    evt.apr_done = '0;
    evt.ctx_ready = 1'b0;
    evt.lll_cap = 1'b0;
    evt.lll_overflow = 1'b0;
    evt.lll_degenerate = 1'b0;
    evt.re_out = 1'b0;
    evt.job_done = 1'b0;
    evt.llr_held = 1'b0;
    ctl.drain_done = 1'b0;
  end

  task automatic pulse_re_in(input int count);
    repeat (count) begin
      @(negedge clk);
      evt.re_in = 1'b1;
      @(negedge clk);
      evt.re_in = 1'b0;
    end
  endtask

  task automatic wait_code(input wait_e ch_waiting, input int ch_seq, input wait_e re_waiting, input int re_seq,
                           input logic llr_held, input logic [31:0] expected, input string what);
    @(negedge clk);
    evt.ch_waiting = ch_waiting;
    evt.ch_seq = (SLOT_W + 1)'(ch_seq);
    evt.re_waiting = re_waiting;
    evt.re_seq = (SLOT_W + 1)'(re_seq);
    evt.llr_held = llr_held;
    read_expect({"STATUS wait, ", what}, TGL_STATUS, TGL_STATUS_WAIT_MASK, expected << TGL_STATUS_WAIT_SHIFT);
  endtask

  // JOB PUSH
  task automatic push(input logic [31:0] prb, input logic [31:0] cfg, input logic [31:0] tag);
    write_ok(TGL_JOB_PRB, prb);
    write_ok(TGL_JOB_CFG, cfg);
    write_ok(TGL_JOB_TAG, tag);
    write_ok(TGL_JOB_PUSH, 32'd1);
  endtask

  function automatic logic [31:0] valid_cfg(input int bank);
    return (32'd2 << 0) | (32'd4 << 4) | (TGL_MOD_QAM64 << 12) | (32'd8 << 16) | (32'(bank) << 24)
        | (32'd1 << 28);
  endfunction

  task automatic wait_valid(input int client);
    int cycles = 0;
    while (!client_valid[client]) begin
      @(posedge clk);
      cycles++;
      if (cycles > 50) begin
        $error("client %0d never saw a queued job", client);
        errors++;
        return;
      end
    end
  endtask

  task automatic take(input int client, input logic [TAG_W-1:0] expected_tag, input int expected_slot);
    wait_valid(client);
    check($sformatf("client %0d tag", client), 32'(client_tag[client]), 32'(expected_tag));
    check($sformatf("client %0d slot", client), 32'(client_slot[client]), 32'(expected_slot));
    @(negedge clk);
    advance[client] = 1'b1;
    @(negedge clk);
    advance[client] = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    advance = '0;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // RESET VALUES AND IDENTITY
    read_expect("ID", TGL_ID, '1, TGL_ID_VALUE);
    read_expect("BUILD", TGL_BUILD, '1, 32'(NUM_PRB) << TGL_BUILD_PRBS_SHIFT);
    read_expect("JOB_LLL", TGL_JOB_LLL, '1, TGL_JOB_LLL_CAP_DEFAULT);
    read_expect("STATUS after reset", TGL_STATUS, TGL_STATUS_PHASE_MASK | TGL_STATUS_EMPTY | TGL_STATUS_FULL,
                TGL_STATUS_EMPTY | (TGL_PHASE_RUN));
    read_expect("JOB_LAST after reset", TGL_JOB_LAST, '1, 32'd0);

    // SHADOW REGISTERS
    write_ok(TGL_JOB_CFG, CFG_SAMPLE);
    read_expect("JOB_CFG", TGL_JOB_CFG, '1, CFG_SAMPLE);
    write_ok(TGL_CTX_ADDR, '1);
    read_expect("CTX_ADDR", TGL_CTX_ADDR, '1,
                TGL_CTX_ADDR_PRB_MASK | TGL_CTX_ADDR_BANK_MASK | TGL_CTX_ADDR_FIELD_MASK | TGL_CTX_ADDR_WORD_MASK);

    // FIELD LAYOUT OF THE HEADER AGAINST THE DESCRIPTOR
    write_ok(TGL_JOB_PRB, (32'd7 << TGL_JOB_PRB_FIRST_SHIFT) | (32'd3 << TGL_JOB_PRB_COUNT_SHIFT));
    write_ok(TGL_JOB_TAG, 32'h5A);
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("JOB_LAST after push", TGL_JOB_LAST, '1, TGL_JOB_LAST_VALID | 32'd0);
    wait_valid(0);
    check("desc.layers", 32'(job[0].desc.layers), 32'd5);
    check("desc.ports", 32'(job[0].desc.ports), 32'd13);
    check("desc.modulation", 32'(job[0].desc.modulation), TGL_MOD_QAM64);
    check("desc.k", 32'(job[0].desc.k), 32'd7);
    check("desc.pass", 32'(job[0].desc.pass), 32'(PASS_DETECT));
    check("desc.bank", 32'(job[0].desc.bank), 32'd1);
    check("desc.symbols", 32'(job[0].desc.symbols), 32'd11);
    check("desc.first_prb", 32'(job[0].desc.first_prb), 32'd7);
    check("desc.prb_count", 32'(job[0].desc.prb_count), 32'd3);
    check("desc.swap_cap", 32'(job[0].desc.swap_cap), TGL_JOB_LLL_CAP_DEFAULT);
    take(0, 8'h5A, 0);
    take(1, 8'h5A, 0);
    read_expect("STATUS one job", TGL_STATUS, TGL_STATUS_COUNT_MASK, 32'd1 << TGL_STATUS_COUNT_SHIFT);
    take(2, 8'h5A, 0);
    read_expect("STATUS empty", TGL_STATUS, TGL_STATUS_EMPTY | TGL_STATUS_COUNT_MASK, TGL_STATUS_EMPTY);

    // VALIDATION
    write_ok(TGL_JOB_CFG, (32'd5 << 0) | (32'd4 << 4) | (32'd8 << 16) | (32'd1 << 28));
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("ERROR layers above ports", TGL_ERROR, '1, TGL_ERR_DESC_INVALID);
    write_ok(TGL_ERROR, TGL_ERR_DESC_INVALID);
    read_expect("ERROR cleared", TGL_ERROR, '1, 32'd0);
    write_ok(TGL_JOB_CFG, valid_cfg(0) | (TGL_PASS_STORE << 20));
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("ERROR store without iterative pass", TGL_ERROR, '1, TGL_ERR_DESC_INVALID);
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_JOB_PRB, (32'd270 << 0) | (32'd4 << 16));
    write_ok(TGL_JOB_CFG, valid_cfg(0));
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("ERROR PRB range", TGL_ERROR, '1, TGL_ERR_DESC_INVALID);
    write_ok(TGL_ERROR, '1);

    // A FULL TABLE HOLDS FAR MORE THAN ONE OCCASION OF ONE-PRB JOBS
    write_ok(TGL_JOB_PRB, (32'd0 << 0) | (32'd1 << 16));
    for (int n = 0; n < DEPTH; n++) begin
      write_ok(TGL_JOB_TAG, 32'(n & 8'hFF));
      write_ok(TGL_JOB_PUSH, 32'd1);
    end
    read_expect("ERROR after filling", TGL_ERROR, '1, 32'd0);
    read_expect("STATUS full", TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                TGL_STATUS_FULL | (32'(DEPTH) << TGL_STATUS_COUNT_SHIFT));
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("ERROR table full", TGL_ERROR, '1, TGL_ERR_TABLE_FULL);
    write_ok(TGL_ERROR, '1);

    // CLIENTS WALK THE TABLE IN ORDER, AND ONLY THE LAST ONE FREES ENTRIES
    for (int n = 0; n < 40; n++) take(0, 8'(n), (n + 1) % DEPTH);
    for (int n = 0; n < 20; n++) take(1, 8'(n), (n + 1) % DEPTH);
    read_expect("STATUS still full", TGL_STATUS, TGL_STATUS_FULL, TGL_STATUS_FULL);
    for (int n = 0; n < 10; n++) take(2, 8'(n), (n + 1) % DEPTH);
    read_expect("STATUS ten freed", TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                32'(DEPTH - 10) << TGL_STATUS_COUNT_SHIFT);

    // COUNTERS AND INTERRUPT
    pulse_re_in(3);
    read_expect("CNT_RE_IN", TGL_CNT_RE_IN, '1, 32'd3);
    write_ok(TGL_IRQ_ERR_EN, TGL_ERR_RE_EARLY_LAST);
    check("irq idle", 32'(irq), 32'd0);
    @(negedge clk);
    evt.re_early_last = 1'b1;
    @(negedge clk);
    evt.re_early_last = 1'b0;
    repeat (2) @(posedge clk);
    check("irq raised", 32'(irq), 32'd1);
    write_ok(TGL_ERROR, TGL_ERR_RE_EARLY_LAST);
    repeat (2) @(posedge clk);
    check("irq cleared", 32'(irq), 32'd0);

    // CONTEXT READBACK
    write_ok(TGL_CTX_ADDR, 32'h0012_1205);
    read_expect("CTX_DATA", TGL_CTX_DATA, '1, ~32'h0012_1205);
    read_expect("CTX_STATE asks for field 15", TGL_CTX_STATE, '1, ~32'h0012_F205);

    // UNMAPPED ADDRESSES
    read(12'h03C, data, resp);
    check("unmapped read response", 32'(resp), 32'd2);
    check("unmapped read data", data, 32'd0);
    write(12'h100, 32'hFFFF_FFFF, resp);
    check("unmapped write response", 32'(resp), 32'd2);

    // SOFT RESET
    write_ok(TGL_CTRL, TGL_CTRL_SOFT_RESET);
    read_expect("STATUS draining", TGL_STATUS, TGL_STATUS_PHASE_MASK, TGL_PHASE_DRAIN);
    if (!ctl.drain_req) begin
      $error("drain not requested");
      errors++;
    end
    @(negedge clk);
    ctl.drain_done = 1'b1;
    @(negedge clk);
    ctl.drain_done = 1'b0;
    if (!ctl.dp_reset) begin
      $error("datapath reset not asserted after the drain");
      errors++;
    end
    repeat (SOFT_RESET_CYCLES + 2) @(posedge clk);
    read_expect("STATUS flushing", TGL_STATUS, TGL_STATUS_PHASE_MASK | TGL_STATUS_EMPTY,
                TGL_PHASE_FLUSH | TGL_STATUS_EMPTY);
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("ERROR push blocked", TGL_ERROR, '1, TGL_ERR_PUSH_BLOCKED);
    write_ok(TGL_CTRL, TGL_CTRL_RESTART);
    read_expect("STATUS running", TGL_STATUS, TGL_STATUS_PHASE_MASK, TGL_PHASE_RUN);
    read_expect("JOB_CFG kept", TGL_JOB_CFG, '1, valid_cfg(0));
    read_expect("CNT_RE_IN kept", TGL_CNT_RE_IN, '1, 32'd3);
    write_ok(TGL_JOB_PUSH, 32'd1);
    take(0, 8'(DEPTH - 1), 0);

    // WAIT CODE OF THE OLDEST JOB
    // The job pushed after the restart is the oldest, seq 0. A side that reports on a younger job is not
    // shown, and once neither side holds input of the oldest job only a held m_llr shows.
    wait_code(WAIT_S_CH, 0, WAIT_S_RE, 0, 1'b1, TGL_WAIT_S_CH, "channel side on the oldest job");
    wait_code(WAIT_NONE, 0, WAIT_S_RE, 0, 1'b1, TGL_WAIT_S_RE, "RE side on the oldest job");
    wait_code(WAIT_S_CH, 1, WAIT_S_RE, 0, 1'b1, TGL_WAIT_S_RE, "channel side on a younger job");
    wait_code(WAIT_NONE, 0, WAIT_S_RE, 1, 1'b1, TGL_WAIT_NONE, "channel side open without a wait");
    wait_code(WAIT_S_CH, 1, WAIT_CTX, 1, 1'b0, TGL_WAIT_NONE, "input complete, m_llr free");
    wait_code(WAIT_S_CH, 1, WAIT_CTX, 1, 1'b1, TGL_WAIT_M_LLR, "input complete, m_llr held");
    take(1, 8'(DEPTH - 1), 0);
    take(2, 8'(DEPTH - 1), 0);
    wait_code(WAIT_S_CH, 1, WAIT_CTX, 1, 1'b0, TGL_WAIT_S_CH, "next job after the oldest left");

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
