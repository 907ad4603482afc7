class tb_host;
  virtual tb_axil_if vif;
  virtual tb_sys_if sys;
  int max_delay = 2;  // random delay of each channel, in cycles
  int timeout = 2000;
  bit write_busy;
  bit read_busy;
  int write_ticket;  // callers are served in the order they asked, so a poll loop cannot starve another
  int write_serving;
  int read_ticket;
  int read_serving;
  longint last_b_cycle;
  longint last_write_accept_cycle;  // both address and data taken
  longint last_ar_cycle;
  longint last_response_cycle;  // first cycle of BVALID
  longint last_r_cycle;
  longint first_rvalid_cycle;  // of the last read, for the readback fetch time
  logic [31:0] shadow[3];  // JOB_PRB, JOB_CFG and JOB_TAG as last written
  bit shadow_known;

  function new(virtual tb_axil_if vif, virtual tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  task automatic idle();
    vif.awvalid <= 0;
    vif.wvalid <= 0;
    vif.bready <= 0;
    vif.arvalid <= 0;
    vif.rready <= 0;
    vif.awprot <= '0;
    vif.arprot <= '0;
    vif.awaddr <= '0;
    vif.araddr <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
  endtask

  // Drops a transfer in flight at a hard reset; the caller gives up on it.
  task automatic abort();
    vif.awvalid <= 0;
    vif.wvalid <= 0;
    vif.bready <= 0;
    vif.arvalid <= 0;
    vif.rready <= 0;
    write_busy = 0;
    read_busy = 0;
    write_serving = write_ticket;
    read_serving = read_ticket;
    shadow_known = 0;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, input logic [3:0] strobe,
                       output logic [1:0] response, input int aw_delay = -1, input int w_delay = -1);
    int cycles = 0;
    bit aw_done = 0;
    bit w_done = 0;
    int b_delay = $urandom_range(0, max_delay);
    int ticket;
    if (aw_delay < 0) aw_delay = $urandom_range(0, max_delay);
    if (w_delay < 0) w_delay = $urandom_range(0, max_delay);
    ticket = write_ticket++;
    while (write_busy || ticket != write_serving) @(posedge vif.clk);
    write_serving++;
    write_busy = 1;
    response = 2'bxx;

    // ADDRESS AND DATA
    vif.awaddr <= address;
    vif.wdata <= data;
    vif.wstrb <= strobe;
    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && cycles >= aw_delay;
      vif.wvalid <= !w_done && cycles >= w_delay;
      @(posedge vif.clk);
      if (!write_busy) return;
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (++cycles > timeout) begin
        fail($sformatf("host: write to 0x%03h not accepted in %0d cycles", address, timeout));
        break;
      end
    end
    last_write_accept_cycle = sys.cycle;
    vif.awvalid <= 0;
    vif.wvalid <= 0;

    // RESPONSE
    cycles = 0;
    vif.bready <= (b_delay == 0);
    last_response_cycle = -1;
    forever begin
      @(posedge vif.clk);
      if (!write_busy) return;
      if (vif.bvalid && last_response_cycle < 0) last_response_cycle = sys.cycle;
      if (vif.bvalid && vif.bready) break;
      if (++cycles >= b_delay) vif.bready <= 1;
      if (cycles > timeout) begin
        fail($sformatf("host: no write response for 0x%03h in %0d cycles", address, timeout));
        break;
      end
    end
    response = vif.bresp;
    last_b_cycle = sys.cycle;
    vif.bready <= 0;
    write_busy = 0;
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic [1:0] response,
                      input int ar_delay = -1);
    int cycles = 0;
    int r_delay = $urandom_range(0, max_delay);
    int ticket;
    if (ar_delay < 0) ar_delay = $urandom_range(0, max_delay);
    ticket = read_ticket++;
    while (read_busy || ticket != read_serving) @(posedge vif.clk);
    read_serving++;
    read_busy = 1;
    data = 'x;
    response = 2'bxx;

    // ADDRESS
    vif.araddr <= address;
    forever begin
      vif.arvalid <= cycles >= ar_delay;
      @(posedge vif.clk);
      if (!read_busy) return;
      if (vif.arvalid && vif.arready) break;
      if (++cycles > timeout) begin
        fail($sformatf("host: read of 0x%03h not accepted in %0d cycles", address, timeout));
        break;
      end
    end
    last_ar_cycle = sys.cycle;
    vif.arvalid <= 0;

    // DATA
    cycles = 0;
    first_rvalid_cycle = -1;
    vif.rready <= (r_delay == 0);
    forever begin
      @(posedge vif.clk);
      if (!read_busy) return;
      if (vif.rvalid && first_rvalid_cycle < 0) first_rvalid_cycle = sys.cycle;
      if (vif.rvalid && vif.rready) break;
      if (++cycles >= r_delay) vif.rready <= 1;
      if (cycles > timeout) begin
        fail($sformatf("host: no read data for 0x%03h in %0d cycles", address, timeout));
        break;
      end
    end
    data = vif.rdata;
    response = vif.rresp;
    last_r_cycle = sys.cycle;
    vif.rready <= 0;
    read_busy = 0;
  endtask

  // CHECKED ACCESSES
  task automatic write_check(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF,
                             logic [1:0] expected = RESP_OKAY);
    logic [1:0] response;
    write(address, data, strobe, response);
    if (response !== expected)
      fail($sformatf("host: write 0x%08h to 0x%03h answered %b, expected %b", data, address, response, expected));
  endtask

  task automatic read_check(logic [11:0] address, logic [31:0] expected, logic [31:0] mask = '1,
                            logic [1:0] expected_response = RESP_OKAY, string what = "");
    logic [31:0] data;
    logic [1:0] response;
    read(address, data, response);
    if (response !== expected_response)
      fail($sformatf("host: read of 0x%03h %s answered %b, expected %b", address, what, response,
                     expected_response));
    if ((data & mask) !== (expected & mask))
      fail($sformatf("host: read of 0x%03h %s gave 0x%08h, expected 0x%08h under mask 0x%08h", address, what,
                     data, expected, mask));
  endtask

  task automatic read_value(logic [11:0] address, output logic [31:0] data);
    logic [1:0] response;
    read(address, data, response);
    if (response !== RESP_OKAY) fail($sformatf("host: read of 0x%03h answered %b", address, response));
  endtask

  // JOBS
  // Writes only the shadows that differ from the last push, as a host would, so that a
  // shadow that loses its value at a push shows up as a wrong job.
  task automatic push(job_entry_t entry);
    logic [31:0] values[3];
    logic [11:0] addresses[3] = '{REG_JOB_PRB, REG_JOB_CFG, REG_JOB_TAG};
    values = '{entry.prb, entry.cfg, entry.tag};
    for (int i = 0; i < 3; i++) begin
      if (!shadow_known || shadow[i] !== values[i]) begin
        write_check(addresses[i], values[i]);
        shadow[i] = values[i];
      end
    end
    shadow_known = 1;
    write_check(REG_JOB_PUSH, 32'h1);
  endtask

  task automatic status(output logic [31:0] value);
    read_value(REG_STATUS, value);
  endtask
endclass
