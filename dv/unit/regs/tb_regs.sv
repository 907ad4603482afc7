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
    evt.ch_seq = JOB_SEQ_W'(ch_seq);
    evt.re_waiting = re_waiting;
    evt.re_seq = JOB_SEQ_W'(re_seq);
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


  // HANDSHAKE MONITOR
  // Edges are numbered from the first posedge. Stimulus changes at negedges, so an input set after edge n is
  // sampled at edge n + 1, and a value recorded for edge n is the one the design shows after it.
  localparam int HISTORY = 64;

  int          edge_count = 0;
  int          aw_edge = -1;
  int          w_edge = -1;
  int          ar_edge = -1;
  int          b_count = 0;
  int          r_count = 0;
  logic        irq_history[HISTORY];
  logic        dp_reset_history[HISTORY];
  int          dp_reset_run = 0;
  int          dp_reset_last_run = 0;
  longint      event_pulses[5] = '{0, 0, 0, 0, 0};  // re_in, re_out, matrix_in, job_done, lll_cap

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (awvalid && awready) aw_edge <= edge_count + 1;
    if (wvalid && wready) w_edge <= edge_count + 1;
    if (arvalid && arready) ar_edge <= edge_count + 1;
    if (bvalid && bready) b_count <= b_count + 1;
    if (rvalid && rready) r_count <= r_count + 1;
    if (ctl.dp_reset) dp_reset_run <= dp_reset_run + 1;
    else if (dp_reset_run != 0) begin
      dp_reset_last_run <= dp_reset_run;
      dp_reset_run <= 0;
    end
    if (rst_n) begin
      event_pulses[0] <= event_pulses[0] + longint'(evt.re_in);
      event_pulses[1] <= event_pulses[1] + longint'(evt.re_out);
      event_pulses[2] <= event_pulses[2] + longint'(evt.matrix_in);
      event_pulses[3] <= event_pulses[3] + longint'(evt.job_done);
      event_pulses[4] <= event_pulses[4] + longint'(evt.lll_cap);
    end
  end

  always @(negedge clk) begin
    irq_history[edge_count%HISTORY] = irq;
    dp_reset_history[edge_count%HISTORY] = ctl.dp_reset;
  end

  // TIMED ACCESSES
  // A write is presented at the next negedge with bready high and returns once address and data are taken,
  // with the edge that took the later of the two. Its response is left to wait_responses.
  task automatic write_issue(input logic [11:0] addr, input logic [31:0] data, output int accepted);
    bit address_taken = 0;
    bit data_taken = 0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    wvalid = 1'b1;
    wdata = data;
    wstrb = 4'hF;
    bready = 1'b1;
    while (!(address_taken && data_taken)) begin
      @(negedge clk);
      if (awvalid && aw_edge == edge_count) begin
        address_taken = 1;
        awvalid = 1'b0;
      end
      if (wvalid && w_edge == edge_count) begin
        data_taken = 1;
        wvalid = 1'b0;
      end
    end
    accepted = (aw_edge > w_edge) ? aw_edge : w_edge;
  endtask

  task automatic wait_responses(input int count);
    int cycles = 0;
    while (b_count < count) begin
      @(negedge clk);
      if (++cycles > 50) begin
        $error("no write response within 50 cycles");
        errors++;
        break;
      end
    end
    bready = 1'b0;
  endtask

  task automatic write_timed(input logic [11:0] addr, input logic [31:0] data, output int accepted);
    int responses = b_count;
    write_issue(addr, data, accepted);
    wait_responses(responses + 1);
  endtask

  task automatic read_timed(input logic [11:0] addr, output int accepted, output logic [31:0] data);
    int responses = r_count;
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    rready = 1'b1;
    do @(negedge clk); while (ar_edge != edge_count);
    arvalid = 1'b0;
    accepted = ar_edge;
    while (r_count == responses) begin
      if (rvalid) data = rdata;
      @(negedge clk);
    end
    rready = 1'b0;
  endtask

  // ERROR EVENTS
  task automatic drive_error_events(input logic [11:0] mask, input logic value);
    if (mask[3]) evt.re_early_last = value;
    if (mask[4]) evt.re_late_last = value;
    if (mask[5]) evt.ch_early_last = value;
    if (mask[6]) evt.ch_late_last = value;
    if (mask[7]) evt.apr_early_last = value;
    if (mask[8]) evt.apr_late_last = value;
    if (mask[9]) evt.lll_cap = value;
    if (mask[10]) evt.lll_overflow = value;
    if (mask[11]) evt.lll_degenerate = value;
  endtask

  task automatic pulse_error_events(input logic [11:0] mask);
    @(negedge clk);
    drive_error_events(mask, 1'b1);
    @(negedge clk);
    drive_error_events(mask, 1'b0);
  endtask

  // A write presented at edge base + 4 and events sampled at edge base + 4 + offset, for offsets from -3 on.
  task automatic write_with_events(input logic [11:0] addr, input logic [31:0] data, input logic [11:0] events,
                                   input int offset, output int presented, output int accepted);
    int event_edge;
    int taken;
    @(negedge clk);
    presented = edge_count + 4;
    event_edge = presented + offset;
    fork
      write_at(addr, data, presented, taken);
      begin
        while (edge_count < event_edge - 1) @(negedge clk);
        drive_error_events(events, 1'b1);
        @(negedge clk);
        drive_error_events(events, 1'b0);
      end
    join
    accepted = presented + taken;
    repeat (4) @(negedge clk);
  endtask

  // First edge in [from, to] after which irq shows value, or -1
  function automatic int irq_edge(input int from, input int to, input logic value);
    for (int t = from; t <= to; t++) if (irq_history[t%HISTORY] === value) return t;
    return -1;
  endfunction

  // A bit after edge e, set by an event at set_edge and cleared by a write at clear_edge. Set wins a tie.
  function automatic logic bit_after(input int e, input logic start, input int set_edge, input int clear_edge);
    bit set_done = set_edge <= e;
    bit clear_done = clear_edge <= e;
    if (set_done && clear_done) return set_edge >= clear_edge;
    if (set_done) return 1'b1;
    if (clear_done) return 1'b0;
    return start;
  endfunction

  // irq after every edge from first to last against the ERROR bits A and B, each with its set and clear edge.
  // irq follows the bits one edge later.
  task automatic check_irq_history(input string what, input int first, input int last, input logic a_start,
                                   input int a_set, input int a_clear, input logic a_enable, input logic b_start,
                                   input int b_set, input int b_clear, input logic b_enable);
    for (int t = first; t <= last; t++) begin
      logic expected = (bit_after(t - 1, a_start, a_set, a_clear) & a_enable)
          | (bit_after(t - 1, b_start, b_set, b_clear) & b_enable);
      if (irq_history[t%HISTORY] !== expected) begin
        $error("%s: irq %b after edge %0d, expected %b", what, irq_history[t%HISTORY], t, expected);
        errors++;
      end
    end
  endtask

  // COUNTER ACCESS
  localparam logic [11:0] COUNTER_ADDR[5] = '{TGL_CNT_RE_IN, TGL_CNT_RE_OUT, TGL_CNT_MATRIX, TGL_CNT_JOB_DONE,
                                               TGL_CNT_LLL_CAP};
  localparam string COUNTER_NAME[5] = '{"CNT_RE_IN", "CNT_RE_OUT", "CNT_MATRIX", "CNT_JOB_DONE", "CNT_LLL_CAP"};

  task automatic drive_counter_events(input logic [4:0] mask, input logic value);
    if (mask[0]) evt.re_in = value;
    if (mask[1]) evt.re_out = value;
    if (mask[2]) evt.matrix_in = value;
    if (mask[3]) evt.job_done = value;
    if (mask[4]) evt.lll_cap = value;
  endtask

  // A counter cannot be reached near its limit by events in a short run, so its register is forced to the
  // value for one edge without an event and then released, and it counts on from there.
  logic [31:0] preset_value;

  task automatic preset_counter(input int index, input logic [31:0] value);
    @(negedge clk);
    preset_value = value;
    case (index)
      0: force dut.count_re_in = preset_value;
      1: force dut.count_re_out = preset_value;
      2: force dut.count_matrix = preset_value;
      3: force dut.count_job_done = preset_value;
      default: force dut.count_lll_cap = preset_value;
    endcase
    @(negedge clk);
    case (index)
      0: release dut.count_re_in;
      1: release dut.count_re_out;
      2: release dut.count_matrix;
      3: release dut.count_job_done;
      default: release dut.count_lll_cap;
    endcase
  endtask

  task automatic read_counters(output logic [31:0] values[5]);
    logic [1:0] resp;
    foreach (values[i]) read(COUNTER_ADDR[i], values[i], resp);
  endtask


  // READ AND WRITE OF ONE REGISTER IN ONE CYCLE
  // The read is moved until both are taken at the same edge, and it must return the value before the write.
  task automatic read_write_together(input string what, input logic [11:0] addr, input logic [31:0] data,
                                     input logic [31:0] old_value, input logic [31:0] new_value);
    int read_delay = 0;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int write_edge;
      int read_edge;
      logic [31:0] value;
      @(negedge clk);
      fork
        write_timed(addr, data, write_edge);
        begin
          repeat (read_delay) @(negedge clk);
          read_timed(addr, read_edge, value);
        end
      join
      if (read_edge == write_edge) begin
        check({what, ": read taken with the write"}, value, old_value);
        read_expect({what, " after the write"}, addr, '1, new_value);
        return;
      end
      if (read_edge > write_edge) begin
        $error("%s: read taken at edge %0d after the write at %0d with no delay", what, read_edge, write_edge);
        errors++;
        return;
      end
      read_delay += write_edge - read_edge;
      write_ok(addr, old_value);
    end
    $error("%s: no read was taken in the cycle of the write", what);
    errors++;
  endtask

  task automatic same_cycle_accesses();
    logic [31:0] count;
    logic [1:0] resp;
    write_ok(TGL_JOB_TAG, 32'h11);
    read_write_together("JOB_TAG", TGL_JOB_TAG, 32'h22, 32'h11, 32'h22);
    write_ok(TGL_JOB_WIN, 32'h123);
    read_write_together("JOB_WIN", TGL_JOB_WIN, 32'h7FF, 32'h123, 32'h7FF);
    write_ok(TGL_IRQ_EVT_EN, 32'h0);
    read_write_together("IRQ_EVT_EN", TGL_IRQ_EVT_EN, 32'h1, 32'h0, 32'h1);
    write_ok(TGL_IRQ_EVT_EN, 32'h0);
    write_ok(TGL_CTX_ADDR, 32'h0000_0005);
    read_write_together("CTX_ADDR", TGL_CTX_ADDR, 32'h0003_2107, 32'h0000_0005, 32'h0003_2107);
    write_ok(TGL_ERROR, '1);
    pulse_error_events(TGL_ERR_RE_LATE_LAST | TGL_ERR_CH_EARLY_LAST);
    read_write_together("ERROR W1C", TGL_ERROR, TGL_ERR_CH_EARLY_LAST,
                        TGL_ERR_RE_LATE_LAST | TGL_ERR_CH_EARLY_LAST, TGL_ERR_RE_LATE_LAST);
    write_ok(TGL_ERROR, '1);
    read(TGL_CNT_RE_IN, count, resp);
    read_write_together("CNT_RE_IN written", TGL_CNT_RE_IN, 32'hFFFF_FFFF, count, count);
  endtask

  // SEVERAL COUNTERS AND ERROR BITS IN ONE CYCLE
  task automatic changes_in_one_cycle();
    logic [31:0] start_values[5];
    logic [31:0] end_values[5];
    logic [11:0] all_events = TGL_ERR_RE_EARLY_LAST | TGL_ERR_RE_LATE_LAST | TGL_ERR_CH_EARLY_LAST
        | TGL_ERR_CH_LATE_LAST | TGL_ERR_APR_EARLY_LAST | TGL_ERR_APR_LATE_LAST | TGL_ERR_LLL_CAP
        | TGL_ERR_LLL_OVERFLOW | TGL_ERR_LLL_DEGENERATE;
    write_ok(TGL_ERROR, '1);
    read_counters(start_values);
    @(negedge clk);
    drive_counter_events('1, 1'b1);
    drive_error_events(all_events, 1'b1);
    @(negedge clk);
    drive_counter_events('1, 1'b0);
    drive_error_events(all_events, 1'b0);
    read_counters(end_values);
    foreach (end_values[i]) check({COUNTER_NAME[i], " with every counter in one cycle"}, end_values[i], start_values[i] + 1);
    read_expect("ERROR with every event bit in one cycle", TGL_ERROR, '1, 32'(all_events));
    read_expect("EVENT with JOB_DONE", TGL_EVENT, '1, TGL_EVT_JOB_DONE);
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_EVENT, '1);
  endtask

  // COUNTERS WRAP AT 32 BITS
  task automatic counter_wrap();
    logic [31:0] others[5];
    logic [31:0] values[5];
    for (int index = 0; index < 5; index++) begin
      read_counters(others);
      preset_counter(index, 32'hFFFF_FFFE);
      read_expect({COUNTER_NAME[index], " preset"}, COUNTER_ADDR[index], '1, 32'hFFFF_FFFE);
      for (int step = 1; step <= 3; step++) begin
        @(negedge clk);
        drive_counter_events(5'(1 << index), 1'b1);
        @(negedge clk);
        drive_counter_events(5'(1 << index), 1'b0);
        read_expect($sformatf("%s after %0d events from 0xFFFFFFFE", COUNTER_NAME[index], step), COUNTER_ADDR[index],
                    '1, 32'hFFFF_FFFE + 32'(step));
      end

      // Two events on consecutive edges across the wrap
      preset_counter(index, 32'hFFFF_FFFF);
      @(negedge clk);
      drive_counter_events(5'(1 << index), 1'b1);
      repeat (2) @(negedge clk);
      drive_counter_events(5'(1 << index), 1'b0);
      read_expect({COUNTER_NAME[index], " after two events from 0xFFFFFFFF"}, COUNTER_ADDR[index], '1, 32'd1);

      read_counters(values);
      foreach (values[i])
        if (i != index) check({COUNTER_NAME[i], " while ", COUNTER_NAME[index], " wraps"}, values[i], others[i]);
    end
    write_ok(TGL_ERROR, '1);
  endtask

  // WRITES TO COUNTERS WHILE THEY COUNT
  // Every counter event is held high from before each write until after its response, so an event meets the
  // write in every cycle the write can take effect in. Each counter must count every event and ignore the write.
  task automatic counter_writes_while_counting();
    logic [31:0] start_values[5];
    logic [31:0] end_values[5];
    longint pulses_before[5];
    int accepted;
    write_ok(TGL_ERROR, '1);
    read_counters(start_values);
    pulses_before = event_pulses;
    for (int index = 0; index < 5; index++) begin
      foreach (COUNTER_ADDR[i]) begin
        @(negedge clk);
        drive_counter_events('1, 1'b1);
        repeat (2) @(negedge clk);
        write_timed(COUNTER_ADDR[i], (index % 2 == 0) ? 32'h0 : 32'hFFFF_FFFF, accepted);
        repeat (2) @(negedge clk);
        drive_counter_events('1, 1'b0);
      end
    end
    @(negedge clk);
    read_counters(end_values);
    foreach (end_values[i])
      check({COUNTER_NAME[i], " counting through writes"}, end_values[i], start_values[i] + 32'(event_pulses[i] - pulses_before[i]));
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_EVENT, '1);
  endtask

  // ERROR CLEARED IN THE CYCLE AN EVENT SETS IT
  // The edges at which a W1C write and an event change an ERROR bit are found from irq alone, which follows
  // the bits one edge later. The event is then moved around the clearing edge. At the clearing edge itself
  // the bit must stay set and irq must not drop.
  int clear_delay;  // from the edge a write is presented to the edge irq falls
  int set_delay;  // from the edge an event is sampled to the edge irq rises

  task automatic calibrate_error_timing();
    int presented;
    int accepted;
    int edge_seen;
    int event_edge;
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_IRQ_ERR_EN, TGL_ERR_RE_EARLY_LAST);
    @(negedge clk);
    event_edge = edge_count + 1;
    drive_error_events(TGL_ERR_RE_EARLY_LAST, 1'b1);
    @(negedge clk);
    drive_error_events(TGL_ERR_RE_EARLY_LAST, 1'b0);
    repeat (8) @(negedge clk);
    edge_seen = irq_edge(event_edge, event_edge + 8, 1'b1);
    set_delay = edge_seen - event_edge;
    write_with_events(TGL_ERROR, TGL_ERR_RE_EARLY_LAST, '0, 0, presented, accepted);
    repeat (4) @(negedge clk);
    edge_seen = irq_edge(presented, presented + 12, 1'b0);
    clear_delay = edge_seen - presented;
    $display("W1C timing: irq rises %0d edges after an event, falls %0d edges after a write is presented (taken %0d)",
             set_delay, clear_delay, accepted - presented);
    if (edge_seen < 0 || set_delay < 1 || clear_delay < 1) begin
      $error("irq did not follow the event and the clearing write");
      errors++;
    end
  endtask

  // One trial: bit A set and enabled, a write clears A, and an event on B (which may be A) lands offset edges
  // after the clearing edge.
  task automatic clear_against_event(input string what, input logic [11:0] a, input logic [11:0] b,
                                     input logic b_enable, input int offset);
    int presented;
    int accepted;
    int clear_edge;
    int set_edge;
    logic [31:0] expected;
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_IRQ_ERR_EN, 32'(a) | (b_enable ? 32'(b) : 32'd0));
    pulse_error_events(a);
    repeat (3) @(negedge clk);
    check({what, ": irq before the clear"}, 32'(irq), 32'd1);
    write_with_events(TGL_ERROR, 32'(a), b, clear_delay - set_delay + offset, presented, accepted);
    repeat (4) @(negedge clk);
    clear_edge = presented + clear_delay - 1;
    set_edge = clear_edge + offset;
    if (a == b) begin
      check_irq_history(what, presented, clear_edge + offset + 4, 1'b1, set_edge, clear_edge, 1'b1, 1'b0,
                        1 << 30, 1 << 30, 1'b0);
      expected = (offset >= 0) ? 32'(a) : 32'd0;
    end else begin
      check_irq_history(what, presented, clear_edge + offset + 4, 1'b1, 1 << 30, clear_edge, 1'b1, 1'b0, set_edge,
                        1 << 30, b_enable);
      expected = 32'(b);
    end
    read_expect({what, ": ERROR"}, TGL_ERROR, '1, expected);
  endtask

  task automatic clear_against_set();
    calibrate_error_timing();
    for (int offset = -2; offset <= 2; offset++) begin
      clear_against_event($sformatf("RE_EARLY_LAST cleared, its event %0d edges off", offset), TGL_ERR_RE_EARLY_LAST,
                          TGL_ERR_RE_EARLY_LAST, 1'b1, offset);
      clear_against_event($sformatf("RE_EARLY_LAST cleared, enabled CH_LATE_LAST %0d edges off", offset),
                          TGL_ERR_RE_EARLY_LAST, TGL_ERR_CH_LATE_LAST, 1'b1, offset);
    end
    clear_against_event("RE_EARLY_LAST cleared, masked CH_LATE_LAST at the same edge", TGL_ERR_RE_EARLY_LAST,
                        TGL_ERR_CH_LATE_LAST, 1'b0, 0);
    clear_against_event("LLL_DEGENERATE cleared at its own event", TGL_ERR_LLL_DEGENERATE, TGL_ERR_LLL_DEGENERATE,
                        1'b1, 0);
    write_ok(TGL_ERROR, '1);
    for (int offset = -2; offset <= 2; offset++) job_done_against_clear(offset);
  endtask

  // EVENT.JOB_DONE takes the same rule as ERROR, and its set and clear edges are taken from the ERROR calibration.
  task automatic job_done_against_clear(input int offset);
    int presented;
    int taken;
    int event_edge;
    write_ok(TGL_EVENT, '1);
    @(negedge clk);
    evt.job_done = 1'b1;
    @(negedge clk);
    evt.job_done = 1'b0;
    repeat (3) @(negedge clk);
    read_expect("JOB_DONE before the clear", TGL_EVENT, '1, TGL_EVT_JOB_DONE);
    @(negedge clk);
    presented = edge_count + 4;
    event_edge = presented + clear_delay - set_delay + offset;
    fork
      write_at(TGL_EVENT, TGL_EVT_JOB_DONE, presented, taken);
      begin
        while (edge_count < event_edge - 1) @(negedge clk);
        evt.job_done = 1'b1;
        @(negedge clk);
        evt.job_done = 1'b0;
      end
    join
    repeat (8) @(negedge clk);
    read_expect($sformatf("JOB_DONE cleared, its event %0d edges off", offset), TGL_EVENT, '1,
                (offset >= 0) ? TGL_EVT_JOB_DONE : 32'd0);
  endtask


  // PUSH INTO A FULL TABLE AGAINST A FREED SLOT
  // The edge at which a push is counted and the edge at which a slot freed by the last client shows are both
  // found from the count field of STATUS, so the full flag takes no part in the timing. The push is then moved
  // from two edges before to two edges after the freeing edge.
  int push_show;  // from the edge a push is presented to the first read presented that counts it
  int free_show;  // from the edge an advance is sampled to the first read presented that shows the freed slot
  int push_taken;  // from the edge a push is presented to the edge it is taken
  int read_taken;

  function automatic int table_count(input logic [31:0] status);
    return int'((status & TGL_STATUS_COUNT_MASK) >> TGL_STATUS_COUNT_SHIFT);
  endfunction

  task automatic write_at(input logic [11:0] addr, input logic [31:0] data, input int presented, output int taken);
    int accepted;
    while (edge_count < presented - 2) @(negedge clk);
    write_timed(addr, data, accepted);
    taken = accepted - presented;
  endtask

  task automatic read_at(input logic [11:0] addr, input int presented, output int taken, output logic [31:0] data);
    int accepted;
    while (edge_count < presented - 2) @(negedge clk);
    read_timed(addr, accepted, data);
    taken = accepted - presented;
  endtask

  task automatic advance_at(input int client, input int sampled);
    while (edge_count < sampled - 1) @(negedge clk);
    advance[client] = 1'b1;
    @(negedge clk);
    advance[client] = 1'b0;
  endtask

  // The fill put job n in slot n + 1, behind the first job of the test.
  task automatic expect_oldest(input string what, input int job_index);
    wait_valid(2);
    check({what, ": last client tag"}, 32'(client_tag[2]), 32'(8'(job_index)));
    check({what, ": last client slot"}, 32'(client_slot[2]), 32'((job_index + 1) % DEPTH));
  endtask

  // Clients 0 and 1 must be ahead of client 2, which takes the fill from job oldest on.
  task automatic push_against_free(input int oldest);
    logic [31:0] status;
    logic [31:0] last_job;
    logic [1:0] resp;
    int start_count;
    int count;
    int presented;
    int advanced;
    int write_taken;
    int taken;

    write_ok(TGL_ERROR, '1);
    read(TGL_STATUS, status, resp);
    start_count = table_count(status);

    // PUSH TIMING
    push_show = -1;
    for (int delay = 0; delay <= 8 && push_show < 0; delay++) begin
      read(TGL_STATUS, status, resp);
      count = table_count(status);
      @(negedge clk);
      presented = edge_count + 4;
      fork
        write_at(TGL_JOB_PUSH, 32'd1, presented, write_taken);
        read_at(TGL_STATUS, presented + delay, taken, status);
      join
      if (delay == 0) begin
        push_taken = write_taken;
        read_taken = taken;
      end
      check("push taken", 32'(write_taken), 32'(push_taken));
      check("STATUS read taken", 32'(taken), 32'(read_taken));
      if (table_count(status) == count + 1) push_show = delay;
      else check($sformatf("count read %0d edges after a push", delay), 32'(table_count(status)), 32'(count));
      read_expect("count after a push", TGL_STATUS, TGL_STATUS_COUNT_MASK, 32'(count + 1) << TGL_STATUS_COUNT_SHIFT);
    end
    if (push_show < 0) begin
      $error("no STATUS read counted the push");
      errors++;
      return;
    end

    read(TGL_STATUS, status, resp);
    for (int n = table_count(status); n < DEPTH; n++) write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("STATUS full again", TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                TGL_STATUS_FULL | (32'(DEPTH) << TGL_STATUS_COUNT_SHIFT));
    read_expect("ERROR while filling again", TGL_ERROR, '1, 32'd0);

    // FREED SLOT TIMING
    free_show = -1;
    for (int delay = 0; delay <= 6 && free_show < 0; delay++) begin
      expect_oldest("freed slot timing", oldest);
      @(negedge clk);
      advanced = edge_count + 4;
      fork
        advance_at(2, advanced);
        read_at(TGL_STATUS, advanced + delay, taken, status);
      join
      oldest++;
      check("STATUS read taken", 32'(taken), 32'(read_taken));
      if (table_count(status) == DEPTH - 1) free_show = delay;
      else check($sformatf("count read %0d edges after an advance", delay), 32'(table_count(status)), 32'(DEPTH));
      read_expect("slot freed by the last client", TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                  32'(DEPTH - 1) << TGL_STATUS_COUNT_SHIFT);
      write_ok(TGL_JOB_PUSH, 32'd1);
      read_expect("freed slot taken again", TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                  TGL_STATUS_FULL | (32'(DEPTH) << TGL_STATUS_COUNT_SHIFT));
    end
    if (free_show < 0) begin
      $error("no STATUS read showed the freed slot");
      errors++;
      return;
    end
    $display("Table timing: a push is counted %0d edges after it (taken %0d), a freed slot %0d after the advance",
             push_show, push_taken, free_show);

    // SWEEP
    // At offset 0 the push is counted at the same edge as the freed slot, so it was decided while the table
    // was still full.
    for (int offset = -2; offset <= 2; offset++) begin
      string what = $sformatf("push %0d edges from the freeing edge", offset);
      read(TGL_JOB_LAST, last_job, resp);
      expect_oldest(what, oldest);
      @(negedge clk);
      presented = edge_count + 8 + free_show;
      advanced = presented + push_show - free_show - offset;
      fork
        write_at(TGL_JOB_PUSH, 32'd1, presented, write_taken);
        advance_at(2, advanced);
      join
      oldest++;
      check({what, ": push taken"}, 32'(write_taken), 32'(push_taken));
      if (offset <= 0) begin
        read_expect({what, ": ERROR"}, TGL_ERROR, '1, TGL_ERR_TABLE_FULL);
        read_expect({what, ": STATUS"}, TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                    32'(DEPTH - 1) << TGL_STATUS_COUNT_SHIFT);
        read_expect({what, ": JOB_LAST"}, TGL_JOB_LAST, '1, last_job);
        write_ok(TGL_ERROR, '1);
        read(TGL_STATUS, status, resp);
        if (table_count(status) < DEPTH) write_ok(TGL_JOB_PUSH, 32'd1);
      end else begin
        read_expect({what, ": ERROR"}, TGL_ERROR, '1, 32'd0);
        read_expect({what, ": STATUS"}, TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
                    TGL_STATUS_FULL | (32'(DEPTH) << TGL_STATUS_COUNT_SHIFT));
        read_expect({what, ": JOB_LAST"}, TGL_JOB_LAST, '1,
                    TGL_JOB_LAST_VALID | ((last_job + 32'd1) & TGL_JOB_LAST_SLOT_MASK));
      end
      read_expect({what, ": full for the next trial"}, TGL_STATUS, TGL_STATUS_FULL, TGL_STATUS_FULL);
    end

    // FREE THE SLOTS AGAIN
    for (int n = DEPTH; n > start_count; n--) begin
      take(2, 8'(oldest), (oldest + 1) % DEPTH);
      oldest++;
    end
    read_expect("ERROR after the sweep", TGL_ERROR, '1, 32'd0);
  endtask


  // CTRL IN EVERY PHASE
  // SOFT_RESET acts only while running and RESTART only while flushing, and a push is rejected in every phase
  // of a soft reset. Counter and ERROR events held across the SOFT_RESET write are all kept.
  task automatic expect_phase(input string what, input logic [31:0] phase, input logic drain_req,
                              input logic dp_reset);
    read_expect({what, ": STATUS phase"}, TGL_STATUS, TGL_STATUS_PHASE_MASK, phase);
    check({what, ": drain request"}, 32'(ctl.drain_req), 32'(drain_req));
    check({what, ": datapath reset"}, 32'(ctl.dp_reset), 32'(dp_reset));
  endtask

  task automatic wait_datapath_reset_end();
    int cycles = 0;
    while (ctl.dp_reset || dp_reset_run != 0) begin
      @(negedge clk);
      if (++cycles > 100) begin
        $error("datapath reset still asserted after 100 cycles");
        errors++;
        return;
      end
    end
    check("datapath reset cycles", 32'(dp_reset_last_run), 32'(SOFT_RESET_CYCLES));
  endtask

  task automatic ctrl_in_every_phase();
    logic [31:0] start_values[5];
    logic [31:0] end_values[5];
    longint pulses_before[5];
    logic [31:0] last_job;
    logic [1:0] resp;
    int accepted[3];
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_JOB_PRB, 32'd1 << TGL_JOB_PRB_COUNT_SHIFT);
    write_ok(TGL_JOB_CFG, valid_cfg(0));
    write_ok(TGL_JOB_PUSH, 32'd1);
    read(TGL_JOB_LAST, last_job, resp);
    read_expect("one job queued", TGL_STATUS, TGL_STATUS_COUNT_MASK, 32'd1 << TGL_STATUS_COUNT_SHIFT);

    // RESTART WHILE RUNNING
    write_ok(TGL_CTRL, TGL_CTRL_RESTART);
    expect_phase("RESTART while running", TGL_PHASE_RUN, 1'b0, 1'b0);
    read_expect("job kept by RESTART while running", TGL_STATUS, TGL_STATUS_COUNT_MASK,
                32'd1 << TGL_STATUS_COUNT_SHIFT);

    // SOFT RESET AMID EVENTS
    read_counters(start_values);
    pulses_before = event_pulses;
    @(negedge clk);
    drive_counter_events('1, 1'b1);
    drive_error_events(TGL_ERR_RE_LATE_LAST, 1'b1);
    repeat (2) @(negedge clk);
    write_timed(TGL_CTRL, TGL_CTRL_SOFT_RESET, accepted[0]);
    repeat (2) @(negedge clk);
    drive_counter_events('1, 1'b0);
    drive_error_events(TGL_ERR_RE_LATE_LAST, 1'b0);
    read_counters(end_values);
    foreach (end_values[i])
      check({COUNTER_NAME[i], " counting through the SOFT_RESET write"}, end_values[i],
            start_values[i] + 32'(event_pulses[i] - pulses_before[i]));
    read_expect("ERROR events through the SOFT_RESET write", TGL_ERROR, '1,
                TGL_ERR_RE_LATE_LAST | TGL_ERR_LLL_CAP);
    write_ok(TGL_ERROR, '1);

    // DRAINING
    expect_phase("SOFT_RESET", TGL_PHASE_DRAIN, 1'b1, 1'b0);
    write_ok(TGL_JOB_PUSH, 32'd1);
    read_expect("push while draining", TGL_ERROR, '1, TGL_ERR_PUSH_BLOCKED);
    read_expect("table after a push while draining", TGL_STATUS, TGL_STATUS_COUNT_MASK,
                32'd1 << TGL_STATUS_COUNT_SHIFT);
    read_expect("JOB_LAST after a push while draining", TGL_JOB_LAST, '1, last_job);
    write_ok(TGL_ERROR, '1);
    write_ok(TGL_CTRL, TGL_CTRL_RESTART);
    expect_phase("RESTART while draining", TGL_PHASE_DRAIN, 1'b1, 1'b0);
    write_ok(TGL_CTRL, TGL_CTRL_SOFT_RESET);
    expect_phase("SOFT_RESET while draining", TGL_PHASE_DRAIN, 1'b1, 1'b0);
    write_ok(TGL_CTRL, TGL_CTRL_SOFT_RESET | TGL_CTRL_RESTART);
    expect_phase("both bits while draining", TGL_PHASE_DRAIN, 1'b1, 1'b0);

    // DATAPATH RESET
    // Three writes land inside the 16 cycles, each taken in a cycle that follows an edge with the reset high.
    @(negedge clk);
    ctl.drain_done = 1'b1;
    @(negedge clk);
    ctl.drain_done = 1'b0;
    write_timed(TGL_CTRL, TGL_CTRL_SOFT_RESET, accepted[0]);
    write_timed(TGL_JOB_PUSH, 32'd1, accepted[1]);
    write_timed(TGL_CTRL, TGL_CTRL_RESTART, accepted[2]);
    foreach (accepted[i])
      check($sformatf("write %0d taken during the datapath reset", i), 32'(dp_reset_history[(accepted[i]-1)%HISTORY]),
            32'd1);
    wait_datapath_reset_end();
    read_expect("push during the datapath reset", TGL_ERROR, '1, TGL_ERR_PUSH_BLOCKED);
    write_ok(TGL_ERROR, '1);
    expect_phase("after the datapath reset", TGL_PHASE_FLUSH, 1'b0, 1'b0);
    read_expect("table after the datapath reset", TGL_STATUS, TGL_STATUS_EMPTY | TGL_STATUS_COUNT_MASK,
                TGL_STATUS_EMPTY);
    read_expect("JOB_LAST kept by the soft reset", TGL_JOB_LAST, '1, last_job);

    // FLUSHING
    write_ok(TGL_CTRL, TGL_CTRL_SOFT_RESET);
    expect_phase("SOFT_RESET while flushing", TGL_PHASE_FLUSH, 1'b0, 1'b0);
    write_ok(TGL_CTRL, TGL_CTRL_SOFT_RESET | TGL_CTRL_RESTART);
    expect_phase("both bits while flushing", TGL_PHASE_RUN, 1'b0, 1'b0);
    read_expect("table after the restart", TGL_STATUS, TGL_STATUS_EMPTY | TGL_STATUS_COUNT_MASK, TGL_STATUS_EMPTY);

    // BOTH BITS WHILE RUNNING
    write_ok(TGL_CTRL, TGL_CTRL_SOFT_RESET | TGL_CTRL_RESTART);
    expect_phase("both bits while running", TGL_PHASE_DRAIN, 1'b1, 1'b0);
    @(negedge clk);
    ctl.drain_done = 1'b1;
    @(negedge clk);
    ctl.drain_done = 1'b0;
    wait_datapath_reset_end();
    expect_phase("second soft reset", TGL_PHASE_FLUSH, 1'b0, 1'b0);
    write_ok(TGL_CTRL, TGL_CTRL_RESTART);
    expect_phase("second restart", TGL_PHASE_RUN, 1'b0, 1'b0);
    read_expect("ERROR after both soft resets", TGL_ERROR, '1, 32'd0);
  endtask

  // RST_N CLEARS THE COUNTERS
  task automatic hard_reset_clears();
    logic [31:0] values[5];
    preset_counter(0, 32'hFFFF_FFFF);
    @(negedge clk);
    drive_counter_events('1, 1'b1);
    drive_error_events(TGL_ERR_CH_EARLY_LAST, 1'b1);
    @(negedge clk);
    drive_counter_events('1, 1'b0);
    drive_error_events(TGL_ERR_CH_EARLY_LAST, 1'b0);
    write_ok(TGL_IRQ_ERR_EN, '1);
    read_expect("ERROR before rst_n", TGL_ERROR, '1, TGL_ERR_CH_EARLY_LAST | TGL_ERR_LLL_CAP);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    read_counters(values);
    foreach (values[i]) check({COUNTER_NAME[i], " after rst_n"}, values[i], 32'd0);
    read_expect("ERROR after rst_n", TGL_ERROR, '1, 32'd0);
    read_expect("EVENT after rst_n", TGL_EVENT, '1, 32'd0);
    read_expect("IRQ_ERR_EN after rst_n", TGL_IRQ_ERR_EN, '1, 32'd0);
    read_expect("STATUS after rst_n", TGL_STATUS, '1, TGL_STATUS_EMPTY);
    read_expect("JOB_LAST after rst_n", TGL_JOB_LAST, '1, 32'd0);
    check("irq after rst_n", 32'(irq), 32'd0);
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

    // FULL TABLE AGAINST A FREED SLOT
    for (int n = 20; n < 40; n++) take(1, 8'(n), (n + 1) % DEPTH);
    push_against_free(10);
    read_expect("STATUS ten freed again", TGL_STATUS, TGL_STATUS_FULL | TGL_STATUS_COUNT_MASK,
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

    // CONCURRENT REQUESTS
    write_ok(TGL_ERROR, '1);
    same_cycle_accesses();
    changes_in_one_cycle();
    counter_wrap();
    counter_writes_while_counting();
    clear_against_set();
    ctrl_in_every_phase();
    hard_reset_clears();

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
