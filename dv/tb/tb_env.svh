class tb_env;
  virtual tb_sys_if sys;
  virtual tb_axis_if llr_vif;
  virtual tb_axis_if apr_vif;
  tb_host host;
  tb_source ch;
  tb_source re;
  tb_sink sink;
  tb_ldpc ldpc;
  tb_scoreboard scoreboard;
  tb_readback readback;
  tb_case tcase;
  int num_prb;
  int job_depth;
  bit lr_en;
  bit iter_en;
  int gap_limit = 30;
  int phase = -1;
  bit first_cycle;  // the next command goes out in the first cycle after a reset
  bit first_after_rst;  // that reset was rst_n, so the command must be taken exactly in the second cycle after it
  longint release_cycle = -1;  // the edge after which rst_n is high again, counted like sys.cycle
  bit hold_before_soft_reset;
  bit stale_before_soft_reset;
  bit extra_backpressure;
  bit check_apr_wait;  // STATUS must show a rescore job waiting on s_apr
  bit check_irq;  // every read of ERROR by the script also checks irq against the enables
  bit uniform_latency;  // jobs after the first of a phase must each give one latency per beat count
  bit re_after_readback;  // s_re presents nothing until the phase's readback lines have run
  logic [31:0] irq_error_enable;
  job_cg job_coverage = new();
  real throughput_mres;
  int ch_matrix_period;  // release one matrix per this many cycles, 0 for no pacing
  bit ch_bank_wait;  // hold a job's matrices until the earlier job on its contexts has left m_llr
  longint done_timeout = 400000;
  string case_loaded;  // the case that the power-up reset loaded to present its beats
  int pacing_phase = -1;  // the phase whose matrices the channel source paces
  int re_lead = -1;  // cycles from a matrix's last s_ch beat to the first s_re beat of its PRB, -1 for no gate
  int lead_matrix_of_re[longint];  // first RE of a PRB in the phase to its matrix

  // RE ADMISSION
  // Written by the admission monitor bound into RE ingress
  static longint runs_admitted;
  static longint runs_waited;  // runs that lost an admission slot to their context
  static longint first_waited_run = -1;  // counted from the first run after the power-up reset
  static longint context_wait_slots;
  static longint ready_admit_min = -1;  // READY to the first RE admitted, over the runs that waited
  static longint ready_admit_max = -1;

  // RESET CHECKS
  bit early_next;  // the next phase presents its first beats in the first cycle after the coming reset
  int early_phase = -1;
  int stall_mask;  // inputs stalled with a beat presented before the coming soft reset, s_apr s_re s_ch
  int held_mask;  // inputs that held a beat when the soft reset was answered
  longint soft_guard_from = -1;  // no input beat may be taken after this cycle until flushing
  longint flush_first_cycle = -1;
  bit phase_order_failed;
  int flush_taken_mask;
  int drained_mask;  // inputs that took a beat between the SOFT_RESET response and flushing
  int ready_low_cycles;
  int reset_edges;
  int soft_reset_hold = 16;  // cycles of the soft reset phase

  // RESETS BY CYCLE COUNT
  longint cut_cycle = -1;  // first edge with rst_n low, counted like sys.cycle
  int cut_offset;
  string cut_anchor;
  int cuts;
  int cuts_output_open;
  int cuts_in_matrix;

  function new(virtual tb_sys_if sys, virtual tb_axil_if axil, virtual tb_axis_if ch_vif, virtual tb_axis_if re_vif,
               virtual tb_axis_if apr_vif, virtual tb_axis_if llr_vif);
    this.sys = sys;
    this.llr_vif = llr_vif;
    this.apr_vif = apr_vif;
    host = new(axil, sys);
    ch = new("s_ch", ch_vif, sys);
    re = new("s_re", re_vif, sys);
    scoreboard = new();
    scoreboard.re_source = re;
    sink = new(llr_vif, sys, scoreboard);
    ldpc = new(apr_vif, llr_vif, sys, re);
    readback = new(host, ch, re, ldpc, scoreboard, sys);
  endfunction

  task automatic start();
    host.idle();
    fork
      ch.run();
      re.run();
      sink.run();
      ldpc.run();
      reset_monitor();
    join_none
  endtask

  // NO TRANSFER IN RESET
  // No transfer may be taken in a cycle with rst_n low, nor in the first cycle with rst_n high after it, because
  // the block registers rst_n once. After the SOFT_RESET write is answered, no input beat may be taken before
  // flushing, which begins in the first cycle with every input ready and follows at least 16 cycles with every
  // input ready low.
  task automatic reset_monitor();
    forever begin
      int taken;
      bit register_taken;
      @(posedge sys.clk);
      taken = int'({apr_vif.tvalid && apr_vif.tready, re.vif.tvalid && re.vif.tready, ch.vif.tvalid && ch.vif.tready});
      register_taken = (host.vif.awvalid && host.vif.awready) || (host.vif.wvalid && host.vif.wready)
          || (host.vif.arvalid && host.vif.arready);
      if ((!sys.rst_n || reset_edges > 0) && (taken != 0 || register_taken))
        fail($sformatf("a transfer was taken at cycle %0d with rst_n %s (s_apr s_re s_ch %03b, register %0b)",
                       sys.cycle, sys.rst_n ? "high for the first cycle after a reset" : "low", taken[2:0],
                       register_taken));
      if (!sys.rst_n) begin
        reset_edges++;
      end else begin
        reset_edges = 0;
        if (soft_guard_from >= 0 && sys.cycle > soft_guard_from) begin
          if (ch.vif.tready && re.vif.tready && (apr_vif.tready || !iter_en)) begin
            soft_guard_from = -1;
            flush_first_cycle = sys.cycle;
            flush_taken_mask = taken;
            note($sformatf("flushing from cycle %0d, after %0d cycles with every input ready low", sys.cycle,
                           ready_low_cycles));
            if (ready_low_cycles < soft_reset_hold)
              fail($sformatf("flushing began at cycle %0d, %0d cycles after the last input ready, expected %0d or more",
                             sys.cycle, ready_low_cycles, soft_reset_hold));
          end else if (taken != 0) begin
            drained_mask |= taken;
            fail($sformatf({"inputs s_apr s_re s_ch %03b took a beat at cycle %0d, after the SOFT_RESET response ",
                            "at cycle %0d and before flushing"}, taken[2:0], sys.cycle, soft_guard_from));
          end
        end
      end
      ready_low_cycles = (ch.vif.tready || re.vif.tready || apr_vif.tready) ? 0 : ready_low_cycles + 1;
    end
  endtask

  function automatic bit load_case(string name);
    string root = "build/tb/cases";
    void'($value$plusargs("case_dir=%s", root));
    tcase = new({root, "/", name});
    if (!tcase.load()) return 0;
    if (!ldpc.load(tcase.dir)) return 0;
    if (extra_backpressure) sink.backpressure(40, 5, 50, 1000);
    else if (tcase.ready_percent < 100) sink.backpressure(tcase.ready_percent, 2, 20, 300);
    else sink.backpressure(100);
    return 1;
  endfunction

  // POWER-UP RESET
  // rst_n is low from time zero. A case that gives the length of the first reset has rst_n sampled low at
  // exactly that many edges, and every other test keeps the reset of 16 cycles after the first edge.
  task automatic power_up(string case_name);
    int cycles = 0;
    bit early = 0;
    if (case_name != "") begin
      string root = "build/tb/cases";
      tb_case settings;
      void'($value$plusargs("case_dir=%s", root));
      settings = new({root, "/", case_name});
      settings.load_settings("settings.txt");
      cycles = settings.first_reset_cycles;
      early = settings.first_early;
    end
    if (cycles == 0) begin
      hard_reset(16);
      return;
    end
    if (sys.rst_n !== 1'b0) fail("rst_n is not low at power-up");

    // The first phase presents its beats from time zero, so they are held through the reset.
    if (early) begin
      if (!load_case(case_name)) return;
      case_loaded = case_name;
      fork
        start_early(1);
      join_none
    end
    repeat (cycles) @(posedge sys.clk);
    sys.rst_n <= 1;
    release_cycle = sys.cycle;
    first_cycle = 1;
    first_after_rst = 1;
    note($sformatf("power-up: rst_n low for %0d edges, high from cycle %0d", cycles, sys.cycle + 1));
  endtask

  // RESETS
  task automatic hard_reset(int cycles);
    @(posedge sys.clk);
    sys.rst_n <= 0;
    ch.abort();
    re.abort();
    ldpc.abort();
    host.abort();

    // Beats taken at the edge before rst_n is sampled low still count, so the flush waits one cycle.
    @(posedge sys.clk);
    describe_cut();
    scoreboard.flush("hard reset");
    repeat (cycles - 1) @(posedge sys.clk);
    sys.rst_n <= 1;
    release_cycle = sys.cycle;
  endtask

  // CUT BY CYCLE COUNT
  // The count starts at the edge that took the phase's first s_ch beat, or with from_llr set its first m_llr
  // beat. The task returns two edges before the one that is to sample rst_n low first, because the reset
  // task drives rst_n after its own first edge.
  task automatic wait_cycles(int count, bit from_llr, longint timeout = 400000);
    longint cycles_start = sys.cycle;
    string anchor = from_llr ? "m_llr" : "s_ch";
    @(posedge sys.clk);
    while ((from_llr ? scoreboard.first_cycle : ch.first_cycle) < 0) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("phase %0d: no %s beat after %0d cycles, so the reset cannot be placed", phase, anchor,
                       timeout));
        return;
      end
    end
    cut_offset = count;
    cut_anchor = anchor;
    cut_cycle = (from_llr ? scoreboard.first_cycle : ch.first_cycle) + count;
    if (sys.cycle > cut_cycle - 2)
      fail($sformatf("phase %0d: the reset %0d cycles after the first %s beat comes too late at cycle %0d", phase,
                     count, anchor, sys.cycle + 2));
    while (sys.cycle < cut_cycle - 2) @(posedge sys.clk);
  endtask

  // Called at the first edge with rst_n low, after which nothing more is taken. A matrix is partly taken when
  // the phase's s_ch beats are not a whole number of matrices.
  function automatic void describe_cut();
    longint matrix_beats;
    if (cut_cycle < 0) return;
    if (sys.cycle != cut_cycle)
      fail($sformatf("phase %0d: rst_n first sampled low at cycle %0d, expected %0d", phase, sys.cycle, cut_cycle));
    matrix_beats = (ch.beats_taken - ch.phase_first_beat) % MATRIX_BEATS;
    cuts++;
    if (scoreboard.job_open) cuts_output_open++;
    if (matrix_beats != 0) cuts_in_matrix++;
    note($sformatf({"cut: phase %0d, rst_n low from cycle %0d, %0d cycles after the first %s beat; s_ch took %0d ",
                    "beats (%0d into a matrix), s_re %0d REs, m_llr sent %0d beats, output open %0b"}, phase,
                   sys.cycle, cut_offset, cut_anchor, ch.beats_taken - ch.phase_first_beat, matrix_beats,
                   re.re_taken, scoreboard.phase_beats, scoreboard.job_open));
    cut_cycle = -1;
  endfunction

  // The next phase presents its first beats, a register write and a read from the second cycle of the reset
  // on. None may be taken while rst_n is low or in the first cycle with rst_n high, and the register accesses
  // must be taken in the second.
  task automatic hard_reset_early(int cycles);
    logic [31:0] id;
    logic [1:0] read_response;
    logic [1:0] write_response;
    @(posedge sys.clk);
    sys.rst_n <= 0;
    ch.abort();
    re.abort();
    ldpc.abort();
    host.abort();
    @(posedge sys.clk);
    describe_cut();
    scoreboard.flush("hard reset");
    start_early(1);
    fork
      begin
        repeat (cycles - 1) @(posedge sys.clk);
        sys.rst_n <= 1;
        release_cycle = sys.cycle;
      end
      host.write(REG_JOB_TAG, EARLY_RESET_TAG, 4'hF, write_response, 0, 0);
      host.read(REG_ID, id, read_response, 0);
    join
    note($sformatf("rst_n high from cycle %0d, register write taken at cycle %0d, read at cycle %0d", release_cycle,
                   host.last_write_accept_cycle, host.last_ar_cycle));
    if (host.last_write_accept_cycle != release_cycle + 2 || host.last_ar_cycle != release_cycle + 2)
      fail($sformatf("register accesses presented through the reset were taken at cycles %0d and %0d, expected %0d",
                     host.last_write_accept_cycle, host.last_ar_cycle, release_cycle + 2));
    if (write_response !== RESP_OKAY) fail($sformatf("write presented through the reset answered %b", write_response));
    if (read_response !== RESP_OKAY || id !== ID_VALUE)
      fail($sformatf("read of ID presented through the reset gave 0x%08h, response %b", id, read_response));
    host.read_check(REG_JOB_TAG, EARLY_RESET_TAG, '1, RESP_OKAY, "JOB_TAG written across the reset");
  endtask

  // Starts the next phase at once, so that its first beats are presented in the first cycle after the reset, or
  // during it. Every stream with beats in the phase must present one.
  task automatic start_early(bit in_reset);
    int presented;
    int wanted;
    early_next = 0;
    early_phase = phase + 1;
    start_phase(early_phase, in_reset);

    // The decoder model queues a released job at its next wake-up, so its first beat is presented here.
    @(negedge sys.clk);
    if (!ldpc.holding && ldpc.queue.size() > 0) ldpc.present();
    presented = int'({ldpc.holding, re.holding, ch.holding});
    wanted = int'({ldpc.holding || ldpc.pending > 0, !re.idle(), !ch.idle()});
    fork
      note_first_beats(early_phase, wanted);
    join_none
    note($sformatf("phase %0d presents s_apr s_re s_ch %03b from cycle %0d", early_phase, presented[2:0], sys.cycle));
    if (presented != wanted)
      fail($sformatf("phase %0d has beats on s_apr s_re s_ch %03b but presented %03b in the first cycle", early_phase,
                     wanted[2:0], presented[2:0]));
  endtask

  // Notes the cycle in which each early stream of a phase takes its first beat, counted from the first cycle
  // with rst_n high after a hard reset, or from the cycle that took the RESTART write.
  task automatic note_first_beats(int number, int streams);
    longint from_cycle;
    longint first[3] = '{-1, -1, -1};
    longint apr_base = ldpc.beats_taken;
    while (!sys.rst_n) @(posedge sys.clk);
    from_cycle = sys.cycle;
    repeat (4000) begin
      @(posedge sys.clk);
      if (phase != number) return;
      if (first[0] < 0 && ch.first_cycle >= 0) first[0] = ch.first_cycle;
      if (first[1] < 0 && re.first_cycle >= 0) first[1] = re.first_cycle;
      if (first[2] < 0 && ldpc.beats_taken > apr_base) first[2] = sys.cycle;
      if ((first[0] >= 0 || !streams[0]) && (first[1] >= 0 || !streams[1]) && (first[2] >= 0 || !streams[2])) break;
    end
    note($sformatf("phase %0d: first beats taken %0d (s_ch), %0d (s_re) and %0d (s_apr) cycles after cycle %0d",
                   number, first[0] < 0 ? -1 : first[0] - from_cycle, first[1] < 0 ? -1 : first[1] - from_cycle,
                   first[2] < 0 ? -1 : first[2] - from_cycle, from_cycle));
  endtask

  // INPUTS STALLED BEFORE A SOFT RESET
  // The sink holds m_llr until every input of the mask presents a beat that is not taken.
  task automatic stall_inputs(int mask);
    longint cycles_start = sys.cycle;
    int stalled;
    stall_mask = mask;
    sink.hold_forced = 1;
    forever begin
      @(posedge sys.clk);
      stalled = int'({ldpc.holding && !apr_vif.tready, re.holding && !re.vif.tready, ch.holding && !ch.vif.tready});
      if ((stalled & mask) == mask) break;
      if (sys.cycle - cycles_start > 20000) begin
        fail($sformatf("inputs s_apr s_re s_ch %03b never stalled together, only %03b", mask[2:0], stalled[2:0]));
        return;
      end
    end
    repeat (10) @(posedge sys.clk);
  endtask

  // CONTEXT IN PREPARATION
  // Polls the contexts of a job until one of them is BUSY, so that the reset that follows meets a preparation.
  task automatic wait_busy(int bank, int first, int count, int timeout = 20000);
    logic [31:0] value;
    longint cycles_start = sys.cycle;
    forever begin
      for (int prb = first; prb < first + count; prb++) begin
        host.write_check(REG_CTX_ADDR, (32'(bank) << 9) | 32'(prb));
        host.read_value(REG_CTX_STATE, value);
        if (int'(value[1:0]) == CTX_BUSY) begin
          note($sformatf("context bank %0d PRB %0d BUSY at cycle %0d", bank, prb, host.last_r_cycle));
          return;
        end
      end
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("no context of bank %0d PRBs %0d to %0d was BUSY within %0d cycles", bank, first,
                       first + count - 1, timeout));
        return;
      end
    end
  endtask

  task automatic wait_phase(int value, int timeout = 5000);
    logic [31:0] status;
    longint cycles_start = sys.cycle;
    forever begin
      host.status(status);
      if (flush_first_cycle >= 0 && host.last_ar_cycle > flush_first_cycle && !phase_order_failed
          && (int'(status[1:0]) == PHASE_DRAINING || int'(status[1:0]) == PHASE_SOFT_RESET)) begin
        phase_order_failed = 1;
        fail($sformatf("STATUS phase %0d at cycle %0d, after an input beat was taken at cycle %0d", status[1:0],
                       host.last_ar_cycle, flush_first_cycle));
      end
      if (int'(status[1:0]) == value) return;
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("STATUS phase is %0d after %0d cycles, expected %0d", status[1:0], timeout, value));
        return;
      end
    end
  endtask

  // Starts a soft reset and returns in the flushing phase with both sources drained.
  task automatic soft_reset_to_flush(int timeout = 5000);
    bit held;
    longint cycles_start;
    logic [31:0] status;
    scoreboard.soft_reset_armed();
    flush_first_cycle = -1;
    drained_mask = 0;
    phase_order_failed = 0;
    host.write_check(REG_CTRL, CTRL_SOFT_RESET);
    soft_guard_from = host.last_b_cycle;
    held = llr_vif.tvalid && !llr_vif.tready;
    scoreboard.soft_reset_answered(host.last_b_cycle, held);
    note($sformatf("soft reset answered at cycle %0d, m_llr beat held %0b, s_ch holding %0b, s_re holding %0b",
                   host.last_b_cycle, held, ch.holding, re.holding));
    ch.stop();
    re.stop();
    ldpc.stop();
    @(negedge sys.clk);
    held_mask = int'({ldpc.holding, re.holding, ch.holding});
    wait_phase(PHASE_FLUSHING, timeout);

    // SOURCES DRAIN
    cycles_start = sys.cycle;
    while (!(ch.idle() && re.idle() && ldpc.idle())) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > timeout) begin
        fail("stale stream beats were not taken while flushing");
        break;
      end
    end
    host.status(status);
    if (status[1:0] != PHASE_FLUSHING) fail($sformatf("STATUS phase %0d while flushing", status[1:0]));
    scoreboard.soft_reset_done();

    // FIRST FLUSHING CYCLE
    // Every input that held a beat through draining and the soft reset takes it in the first flushing cycle.
    if (held_mask != 0) begin
      note($sformatf("inputs s_apr s_re s_ch %03b held a beat through the soft reset", held_mask[2:0]));
      if (flush_first_cycle < 0) fail("no held input beat was taken after the soft reset");
      else if ((held_mask & ~flush_taken_mask & ~drained_mask) != 0)
        fail($sformatf("inputs s_apr s_re s_ch %03b held a beat, and only %03b took it in the first flushing cycle %0d",
                       held_mask[2:0], flush_taken_mask[2:0], flush_first_cycle));
    end
    soft_guard_from = -1;

    // SECOND WRITE HAS NO EFFECT
    host.write_check(REG_CTRL, CTRL_SOFT_RESET);
    host.status(status);
    if (status[1:0] != PHASE_FLUSHING) fail($sformatf("SOFT_RESET while flushing changed STATUS to 0x%08h", status));
  endtask

  task automatic restart();
    logic [31:0] status;
    host.write_check(REG_CTRL, CTRL_RESTART);
    host.status(status);
    if (status[1:0] != PHASE_RUNNING || !status[2] || status[25:16] != 0)
      fail($sformatf("STATUS 0x%08h after RESTART, expected running and an empty job table", status));
  endtask

  // HOLD AND STALL BEFORE A SOFT RESET
  task automatic hold_open_job();
    longint cycles_start = sys.cycle;
    while (!(scoreboard.job_open && llr_vif.tvalid)) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > 10000) begin
        fail("no open job output to hold before the soft reset");
        return;
      end
    end
    sink.hold_forced = 1;
    repeat (20) @(posedge sys.clk);
    if (!llr_vif.tvalid) fail("m_llr_tvalid dropped while the sink held it");
  endtask

  // The sink holds until s_re stalls with a beat presented. s_ch must still have beats to send, so it
  // presents one when the soft reset stops the inputs.
  task automatic stall_sources();
    longint cycles_start = sys.cycle;
    sink.hold_forced = 1;
    while (!(re.holding && !re.vif.tready)) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > 10000) begin
        fail("s_re never stalled with a beat presented while m_llr was held");
        return;
      end
    end
    repeat (10) @(posedge sys.clk);
    if (ch.idle()) fail("s_ch had sent every beat, so no stale s_ch beat is left for the flush");
  endtask

  task automatic soft_reset();
    logic [31:0] status;
    if (hold_before_soft_reset) hold_open_job();
    if (stale_before_soft_reset) stall_sources();
    fork
      soft_reset_to_flush();
      if (hold_before_soft_reset || stale_before_soft_reset || stall_mask != 0) begin
        repeat (200) @(posedge sys.clk);
        host.status(status);
        if ((hold_before_soft_reset || stall_mask != 0) && status[1:0] != PHASE_DRAINING)
          fail($sformatf("STATUS phase %0d while a beat is held, expected draining", status[1:0]));

        // PUSH WHILE DRAINING
        if (stall_mask != 0) begin
          host.write_check(REG_JOB_PUSH, 32'h1);
          host.read_check(REG_ERROR, 32'(1 << ERR_PUSH_BLOCKED), 32'(1 << ERR_PUSH_BLOCKED), RESP_OKAY,
                          "after a push while draining");
          host.write_check(REG_ERROR, 32'(1 << ERR_PUSH_BLOCKED));
        end
        sink.hold_forced = 0;
      end
    join
    stall_mask = 0;
    host.write_check(REG_CTRL, CTRL_RESTART);
    first_cycle = 1;
    first_after_rst = 0;
  endtask

  // SCRIPT
  task automatic command_write(logic [11:0] address, logic [31:0] data);
    logic [31:0] id;
    logic [1:0] read_response;
    logic [1:0] write_response;
    longint offered = sys.cycle;
    if (address == REG_JOB_PUSH) sample_push();
    if (!first_cycle) begin
      host.write_check(address, data);
      return;
    end
    first_cycle = 0;
    fork
      host.write(address, data, 4'hF, write_response, 0, 0);
      host.read(REG_ID, id, read_response, 0);
    join
    first_access_taken($sformatf("write to 0x%03h", address), offered, host.last_write_accept_cycle);
    first_access_taken("read of ID", offered, host.last_ar_cycle);
    first_after_rst = 0;
    if (write_response !== RESP_OKAY) fail($sformatf("write to 0x%03h in the first cycle answered %b", address,
                                                     write_response));
    if (read_response !== RESP_OKAY || id !== ID_VALUE)
      fail($sformatf("read of ID in the first cycle gave 0x%08h, response %b", id, read_response));
  endtask

  // FIRST ACCESS AFTER RST_N
  // An access offered in the first cycle with rst_n high must wait exactly one cycle, and one offered later is
  // taken at once, because the register file is idle.
  function automatic void first_access_taken(string what, longint offered, longint taken);
    longint wanted = (offered + 1 > release_cycle + 2) ? offered + 1 : release_cycle + 2;
    if (!first_after_rst) return;
    if (taken != wanted)
      fail($sformatf("%s offered after cycle %0d was taken at cycle %0d, expected %0d (rst_n high from cycle %0d)",
                     what, offered, taken, wanted, release_cycle + 1));
    else if (offered == release_cycle)
      note($sformatf("%s offered in the first cycle with rst_n high (%0d) and taken in the second", what,
                     release_cycle + 1));
  endfunction

  function automatic void sample_push();
    foreach (tcase.pushes[i])
      if (!tcase.pushes[i].sampled) begin
        logic [31:0] cfg = tcase.pushes[i].cfg;
        job_coverage.sample(int'(cfg[3:0]), int'(cfg[13:12]), int'(cfg[19:16]), int'(cfg[8:4]));
        tcase.pushes[i].sampled = 1;
        return;
      end
  endfunction

  task automatic command_read(logic [11:0] address, logic [31:0] expected, logic [31:0] mask);
    logic [31:0] data;
    logic [1:0] response;
    longint offered = sys.cycle;
    bit first = first_cycle;
    host.read(address, data, response, first_cycle ? 0 : -1);
    first_cycle = 0;
    if (first) begin
      first_access_taken($sformatf("read of 0x%03h", address), offered, host.last_ar_cycle);
      first_after_rst = 0;
    end
    if (response !== RESP_OKAY) fail($sformatf("read of 0x%03h answered %b", address, response));
    if ((data & mask) !== (expected & mask))
      fail($sformatf("read of 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h", address, data, expected, mask));
    if (check_irq && address == REG_ERROR) error_irq(data);
  endtask

  // IRQ FROM ERROR BITS
  // The script reads ERROR once its phase is done, so no bit changes until its next write. EVENT raises no irq
  // here because its enable stays clear while the script runs.
  task automatic error_irq(logic [31:0] error);
    bit wanted = (error & irq_error_enable) != 0;
    repeat (2) @(posedge sys.clk);
    if (sys.irq !== wanted)
      fail($sformatf("irq %0b with ERROR 0x%03h and IRQ_ERR_EN 0x%03h, expected %0b", sys.irq, error[11:0],
                     irq_error_enable[11:0], wanted));
    else note($sformatf("irq %0b with ERROR 0x%03h and IRQ_ERR_EN 0x%03h", sys.irq, error[11:0],
                        irq_error_enable[11:0]));
  endtask

  // Waits until the last beat of the given job of the phase has left m_llr.
  task automatic wait_job(int job, longint timeout = 100000);
    longint cycles_start = sys.cycle;
    while (!scoreboard.job_last_cycle.exists(job)) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("job %0d of phase %0d has not left m_llr after %0d cycles", job, phase, timeout));
        return;
      end
    end
  endtask

  // WAIT STATUS
  // Polls STATUS until the oldest job waits on the given stream or resource, and with steady set requires the
  // next reads to agree, for a wait that the script holds. With holds named (1 a beat held on m_llr, 2 s_apr
  // stopped at its hold target, 4 an s_apr beat presented and not taken, 8 s_apr ready with no beat presented),
  // the step first waits until they are in effect, and then every one of four reads 20 cycles apart must give
  // the code, with the holds in effect at every edge from the start of the read to its data.
  localparam int HeldLlr = 1;
  localparam int HeldApr = 2;
  localparam int HeldAprStalled = 4;
  localparam int HeldAprWaiting = 8;

  function automatic bit holds_in_effect(int held);
    if ((held & HeldLlr) != 0 && !(sink.hold_forced && llr_vif.tvalid && !llr_vif.tready)) return 0;
    if ((held & HeldApr) != 0 && !readback.hold_reached(2)) return 0;
    if ((held & HeldAprStalled) != 0 && !(ldpc.holding && apr_vif.tvalid && !apr_vif.tready)) return 0;
    if ((held & HeldAprWaiting) != 0 && !(!ldpc.holding && !apr_vif.tvalid && apr_vif.tready)) return 0;
    return 1;
  endfunction

  static function automatic string hold_names(int held);
    string names = "";
    if ((held & HeldLlr) != 0) names = {names, " m_llr"};
    if ((held & HeldApr) != 0) names = {names, " s_apr"};
    if ((held & HeldAprStalled) != 0) names = {names, " s_apr stalled"};
    if ((held & HeldAprWaiting) != 0) names = {names, " s_apr waiting"};
    return names;
  endfunction

  task automatic status_wait(int wanted, bit steady, int held = 0, int timeout = 20000);
    logic [31:0] status;
    longint cycles_start = sys.cycle;
    if (held != 0) begin
      while (!holds_in_effect(held)) begin
        @(posedge sys.clk);
        if (sys.cycle - cycles_start > timeout) begin
          fail($sformatf("holds%s not in effect after %0d cycles", hold_names(held), timeout));
          return;
        end
      end
      note($sformatf("holds%s in effect at cycle %0d, %0d s_apr beats of the phase taken", hold_names(held),
                     sys.cycle, ldpc.beats_taken - ldpc.phase_base));
      repeat (4) begin
        bit read_done = 0;
        longint released = -1;
        repeat (20) @(posedge sys.clk);
        fork
          begin
            host.status(status);
            read_done = 1;
          end
          while (!read_done) begin
            if (released < 0 && !holds_in_effect(held)) released = sys.cycle;
            @(posedge sys.clk);
          end
        join
        if (released < 0 && !holds_in_effect(held)) released = sys.cycle;
        if (released >= 0)
          fail($sformatf("holds%s not in effect at cycle %0d, during the STATUS read whose data came at cycle %0d",
                         hold_names(held), released, host.last_r_cycle));
        if (int'(status[6:4]) != wanted)
          fail($sformatf("STATUS 0x%08h waits on %0d at cycle %0d with holds%s, expected %0d", status, status[6:4],
                         host.last_r_cycle, hold_names(held), wanted));
      end
      note($sformatf("STATUS 0x%08h at cycle %0d", status, host.last_r_cycle));
      return;
    end
    forever begin
      host.status(status);
      if (int'(status[6:4]) == wanted) break;
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("STATUS 0x%08h waits on %0d after %0d cycles, expected %0d", status, status[6:4], timeout,
                       wanted));
        return;
      end
    end
    note($sformatf("STATUS 0x%08h at cycle %0d", status, host.last_r_cycle));
    check_llr_wait(status);
    if (!steady) return;
    repeat (3) begin
      repeat (20) @(posedge sys.clk);
      host.status(status);
      if (int'(status[6:4]) != wanted)
        fail($sformatf("STATUS 0x%08h waits on %0d at cycle %0d while the script holds the wait on %0d", status,
                       status[6:4], host.last_r_cycle, wanted));
      check_llr_wait(status);
    end
  endtask

  // While the script holds m_llr, a beat that was presented stays until it is taken, so a read of 5 must still
  // find a beat on m_llr when it returns.
  function automatic void check_llr_wait(logic [31:0] status);
    if (int'(status[6:4]) == 5 && sink.hold_forced && !llr_vif.tvalid)
      fail($sformatf("STATUS 0x%08h waits on m_llr at cycle %0d with no beat presented there", status,
                     host.last_r_cycle));
  endfunction

  task automatic start_phase(int number, bit in_reset = 0);
    stream_beat_t beats[$];
    bit measure_latency = (tcase.measure == "latency");
    phase = number;
    scoreboard.expect_phase(tcase, phase);
    scoreboard.measure_latency = measure_latency;
    ch.new_phase();
    re.new_phase();
    ch.use_gaps = (tcase.measure == "none") && !tcase.ch_gaps_given;
    re.use_gaps = (tcase.measure == "none") && !tcase.re_gaps_given;
    ch.new_gaps(gap_limit);
    re.new_gaps(gap_limit);
    tcase.beats_of_phase(phase, 0, beats);
    ch.add(beats);
    beats.delete();
    tcase.beats_of_phase(phase, 1, beats);
    re.add(beats);
    re.stalled = measure_latency || re_after_readback;
    pacing_phase = phase;
    if (re_lead >= 0) begin
      re.stalled = 1;
      fork
        gate_res();
      join_none
    end
    if (ch_bank_wait || ch_matrix_period > 0) ch.stalled = 0;
    if (ch_bank_wait)
      fork
        pace_by_bank();
      join_none
    else if (ch_matrix_period > 0)
      fork
        pace_matrices();
      join_none
    ch.present_now(in_reset);
    re.present_now(in_reset);
    ldpc.start_phase(phase, tcase.measure == "none");
    if (measure_latency) resident_contexts();
  endtask

  // Holds s_re until every context of the phase is READY, so latency is measured with the context resident.
  task automatic resident_contexts();
    longint seen;
    foreach (tcase.pushes[i]) begin
      push_t push = tcase.pushes[i];
      bit produced = 0;
      if (push.phase != phase) continue;
      foreach (scoreboard.expected[j])
        if (scoreboard.expected[j].user[7:0] == push.tag) begin
          produced = 1;
          break;
        end
      if (!produced) continue;
      for (int prb = int'(push.prb[8:0]); prb < int'(push.prb[8:0] + push.prb[24:16]); prb++) begin
        wait_context(int'(push.cfg[24]), prb, CTX_READY, seen);
      end
    end
    re.stalled = 0;
  endtask

  // CHANNEL ESTIMATOR PACING
  // Matrix n is released n periods after the phase starts, and released matrices queue while s_ch is not ready.
  // The stall is set at the falling edge, ahead of the rising edge where the source picks its next beat.
  task automatic pace_matrices();
    longint start = sys.cycle;
    int owner = phase;
    while (!ch.idle()) begin
      int next_matrix;
      bit between_matrices;
      @(negedge sys.clk);

      // A reset that starts the next phase hands the source to the pacing of that phase.
      if (pacing_phase != owner) return;
      next_matrix = ch.tlast_cycles.size() + int'(ch.holding && ch.current.last);
      between_matrices = ch.holding ? ch.current.last : (ch.first_cycle < 0 || ch.current.last);
      ch.stalled = between_matrices && sys.cycle < start + longint'(next_matrix) * ch_matrix_period;
    end
    ch.stalled = 0;
    report_pacing(start);
  endtask

  // MATRIX LEAD
  // The first RE of each PRB is presented re_lead cycles after the last s_ch beat of its matrix, or later if
  // s_re is still busy with the REs before it, and the other REs follow at once. Every push of the phase must
  // be a detect job with its matrices, because matrix n of s_ch is taken to be PRB n of the pushes.
  task automatic gate_res();
    longint first_re = 0;
    int matrix = 0;
    int owner = phase;
    lead_matrix_of_re.delete();
    foreach (tcase.pushes[i]) begin
      if (tcase.pushes[i].phase != phase) continue;
      for (int prb = 0; prb < int'(tcase.pushes[i].prb[24:16]); prb++)
        lead_matrix_of_re[first_re + 12 * prb] = matrix++;
      first_re += job_res(tcase.pushes[i].prb, tcase.pushes[i].cfg);
    end
    while (!re.idle()) begin
      longint next_re;
      bit between_res;
      @(negedge sys.clk);
      if (pacing_phase != owner) return;
      next_re = re.re_taken + longint'(re.holding && re.current.re_end);
      between_res = re.holding ? re.current.re_end : (re.first_cycle < 0 || re.current.re_end);
      re.stalled = 0;
      if (between_res && lead_matrix_of_re.exists(next_re)) begin
        int n = lead_matrix_of_re[next_re];
        re.stalled = ch.tlast_cycles.size() <= n || sys.cycle < ch.tlast_cycles[n] + re_lead - 1;
      end
    end
    re.stalled = 0;
  endtask

  // Every RE after the first must be taken by s_re RE_INTERVAL cycles after the RE before it, or one cycle
  // after its first beat was presented if the gate held that beat back.
  function automatic void report_lead();
    longint lead_min = -1;
    longint lead_max = 0;
    longint offer_min = -1;
    int slow = 0;
    foreach (lead_matrix_of_re[first]) begin
      int n = lead_matrix_of_re[first];
      longint lead;
      longint offer;
      if (n >= ch.tlast_cycles.size() || !re.re_first_cycle.exists(first) || !re.re_offer_cycle.exists(first)) begin
        fail($sformatf("lead: matrix %0d or the first RE %0d of its PRB was never taken", n, first));
        return;
      end
      lead = re.re_first_cycle[first] - ch.tlast_cycles[n];
      offer = re.re_offer_cycle[first] - ch.tlast_cycles[n];
      if (lead_min < 0 || lead < lead_min) lead_min = lead;
      if (lead > lead_max) lead_max = lead;
      if (offer_min < 0 || offer < offer_min) offer_min = offer;
    end
    if (offer_min != re_lead)
      fail($sformatf("lead: the first REs of PRBs were presented %0d or more cycles after their matrix, expected %0d",
                     offer_min, re_lead));
    for (longint n = 1; n < re.re_taken; n++) begin
      longint allowed = re.re_end_cycle[n-1] + RE_INTERVAL;
      if (re.re_offer_cycle[n] + 1 > allowed) allowed = re.re_offer_cycle[n] + 1;
      if (re.re_end_cycle[n] > allowed) begin
        slow++;
        if (slow <= 8)
          fail($sformatf("lead: s_re took RE %0d at cycle %0d, and the RE interval allows cycle %0d at the latest", n,
                         re.re_end_cycle[n], allowed));
      end
    end
    $display("FIGURE lead_cycles=%0d", re_lead);
    $display("FIGURE lead_taken_min_cycles=%0d", lead_min);
    $display("FIGURE lead_taken_max_cycles=%0d", lead_max);
    $display("FIGURE lead_res_late=%0d", slow);
  endfunction

  // A matrix whose last beat lags its release by more than the least lag was held by s_ch.
  function automatic void report_pacing(longint start);
    longint lag;
    longint least = -1;
    longint most = 0;
    longint most_matrix = 0;
    int held = 0;
    foreach (ch.tlast_cycles[n]) begin
      lag = ch.tlast_cycles[n] - (start + longint'(n) * ch_matrix_period);
      if (least < 0 || lag < least) least = lag;
    end
    foreach (ch.tlast_cycles[n]) begin
      lag = ch.tlast_cycles[n] - (start + longint'(n) * ch_matrix_period) - least;
      if (lag > 0) held++;
      if (lag > most) begin
        most = lag;
        most_matrix = n;
      end
    end
    note($sformatf("s_ch pacing: %0d matrices at %0d cycles, %0d held, the longest by %0d cycles (matrix %0d)",
                   ch.tlast_cycles.size(), ch_matrix_period, held, most, most_matrix));
  endfunction

  // CHANNELS AS THEIR BANK COMES UP
  // A job's first matrix waits until the last earlier job of the phase on the same bank and PRBs has left m_llr,
  // so its contexts are free and no matrix waits on ownership. Matrices then follow one per period, counted from
  // the release of the matrix before. Every push of the phase must be a valid job with channels, because job n
  // of the scoreboard is taken to be push n.
  task automatic pace_by_bank();
    push_t jobs[$];
    int matrix_job[$];
    int wait_job[$];
    int released = 0;
    longint release_cycle = sys.cycle;
    foreach (tcase.pushes[i])
      if (tcase.pushes[i].phase == phase) jobs.push_back(tcase.pushes[i]);
    foreach (jobs[job]) begin
      int previous = -1;
      for (int earlier = 0; earlier < job; earlier++) begin
        if (jobs[earlier].cfg[24] != jobs[job].cfg[24]) continue;
        if (jobs[earlier].prb[8:0] < jobs[job].prb[8:0] + jobs[job].prb[24:16]
            && jobs[job].prb[8:0] < jobs[earlier].prb[8:0] + jobs[earlier].prb[24:16])
          previous = earlier;
      end
      wait_job.push_back(previous);
      repeat (int'(jobs[job].prb[24:16])) matrix_job.push_back(job);
    end
    ch.stalled = 0;
    while (!ch.idle()) begin
      int next_matrix;
      bit between_matrices;
      @(negedge sys.clk);
      next_matrix = ch.tlast_cycles.size() + int'(ch.holding && ch.current.last);
      between_matrices = ch.holding ? ch.current.last : (ch.first_cycle < 0 || ch.current.last);
      // A matrix presented before this task took over counts as released in its first cycle.
      if (!between_matrices && ch.tlast_cycles.size() >= released) begin
        released = ch.tlast_cycles.size() + 1;
        release_cycle = sys.cycle + ch_matrix_period;
      end
      if (!between_matrices || next_matrix < released) begin
        ch.stalled = 0;
        continue;
      end
      ch.stalled = sys.cycle < release_cycle;
      if (next_matrix < matrix_job.size() && wait_job[matrix_job[next_matrix]] >= 0)
        ch.stalled |= !scoreboard.job_last_cycle.exists(wait_job[matrix_job[next_matrix]]);
      if (!ch.stalled) begin
        released = next_matrix + 1;
        release_cycle = sys.cycle + ch_matrix_period;
      end
    end
    ch.stalled = 0;
    note($sformatf("s_ch: %0d matrices released as their bank came up, at least %0d cycles apart", released,
                   ch_matrix_period));
  endtask

  task automatic wait_context(int bank, int prb, int state, output longint seen_cycle, input int timeout = 20000);
    logic [31:0] value;
    longint cycles_start = sys.cycle;
    host.write_check(REG_CTX_ADDR, (32'(bank) << 9) | 32'(prb));
    forever begin
      host.read_value(REG_CTX_STATE, value);
      if (int'(value[1:0]) == state) break;
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("context bank %0d PRB %0d not in state %0d after %0d cycles", bank, prb, state, timeout));
        break;
      end
    end
    seen_cycle = host.last_r_cycle;
  endtask

  // Polls STATUS while the decoder model holds a rescore job's a priori LLRs back.
  task automatic apr_wait_status(int timeout = 100000);
    logic [31:0] status;
    longint cycles_start = sys.cycle;
    while (!ldpc.decoding) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > timeout) begin
        fail("the decoder model never held a rescore job back");
        return;
      end
    end
    // The rescore job asks for its a priori LLRs only once the store job ahead has written its entries, which
    // can follow the start of the hold by a few cycles, so STATUS is read until it shows the wait.
    do begin
      host.status(status);
    end while (int'(status[6:4]) != 3 && ldpc.decoding);
    note($sformatf("STATUS 0x%08h while the decoder holds its a priori LLRs", status));
    if (int'(status[6:4]) != 3)
      fail($sformatf("STATUS waits on %0d with a rescore job short of its a priori LLRs, expected 3 (s_apr)",
                     status[6:4]));
  endtask

  task automatic wait_done(longint timeout = 400000);
    longint cycles_start = sys.cycle;
    if (check_apr_wait) apr_wait_status();
    while (scoreboard.expected.size() > 0 || !ch.idle() || !re.idle() || !ldpc.idle()) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf({"phase %0d: %0d m_llr beats missing, s_ch %0d, s_re %0d and s_apr %0d beats unsent, ",
                        "%0d rescore jobs unreleased after %0d cycles"}, phase, scoreboard.expected.size(),
                       ch.queue.size() + ch.holding, re.queue.size() + re.holding, ldpc.queue.size() + ldpc.holding,
                       ldpc.pending, timeout));
        return;
      end
    end
    if (re_lead >= 0) report_lead();
    if (tcase.measure == "throughput") measure_throughput();
    if (tcase.measure == "rescore") measure_rescore();
    if (tcase.overlaps > 0) count_overlaps();
    if (tcase.steady) check_steady();
  endtask

  // NO BUBBLE AT PRB AND JOB BOUNDARIES
  // Every context of the phase is resident before s_re starts, s_re then offers a beat in every cycle and m_llr
  // is never held, so s_re must take every RE after the first of the phase at most RE_INTERVAL cycles after the
  // RE before it, across PRB and job boundaries alike. The first REs are taken faster while the block fills.
  function automatic void check_steady();
    bit job_start[longint];
    longint first_re = 0;
    longint boundary_worst = 0;
    longint inside_worst = 0;
    int slow = 0;
    if (re.use_gaps || tcase.ready_percent < 100 || extra_backpressure || tcase.measure != "latency")
      fail("steady: the phase needs resident contexts, s_re without gaps and m_llr never held");
    foreach (tcase.pushes[i])
      if (tcase.pushes[i].phase == phase) begin
        job_start[first_re] = 1;
        first_re += job_res(tcase.pushes[i].prb, tcase.pushes[i].cfg);
      end
    if (first_re != re.re_taken || first_re < 2) begin
      fail($sformatf("steady: phase %0d took %0d REs on s_re and its jobs hold %0d", phase, re.re_taken, first_re));
      return;
    end
    for (longint n = 1; n < re.re_taken; n++) begin
      longint interval = re.re_end_cycle[n] - re.re_end_cycle[n-1];
      if (job_start.exists(n)) begin
        if (interval > boundary_worst) boundary_worst = interval;
      end else if (interval > inside_worst) inside_worst = interval;
      if (interval > RE_INTERVAL) begin
        slow++;
        if (slow <= 8)
          fail($sformatf("steady: s_re took RE %0d of phase %0d %0d cycles after the RE before it%s, expected %0d or less",
                         n, phase, interval, job_start.exists(n) ? ", the first of its job" : "", RE_INTERVAL));
      end
    end
    note($sformatf("steady: %0d REs, intervals of %0d cycles at most across job boundaries and %0d inside jobs",
                   re.re_taken, boundary_worst, inside_worst));
  endfunction

  // LAYER COUNTS MEETING IN THE BLOCK
  // Two jobs in a row with different layer counts meet in the block when s_re takes the first RE of the second
  // before the last beat of the first leaves m_llr. The RE numbers of s_re follow the detect jobs of the phase,
  // so a phase whose s_re RE count differs from its jobs' cannot be counted and fails.
  int overlaps_seen;

  function automatic void count_overlaps();
    push_t jobs[$];
    logic [7:0] tags[int];
    int next_push = 0;
    longint first_re = 0;
    int previous = -1;
    foreach (tcase.pushes[i])
      if (tcase.pushes[i].phase == phase) jobs.push_back(tcase.pushes[i]);
    foreach (tcase.llr_beats[i])
      if (tcase.llr_beats[i].phase == phase) tags[tcase.llr_beats[i].job] = tcase.llr_beats[i].user[7:0];

    foreach (tags[job]) begin
      push_t push;
      while (next_push < jobs.size() && jobs[next_push].tag != tags[job]) next_push++;
      if (next_push == jobs.size()) begin
        fail($sformatf("overlaps: job %0d of phase %0d (tag 0x%02h) matches no push", job, phase, tags[job]));
        return;
      end
      push = jobs[next_push++];
      if (push.cfg[21:20] == 2'd2) begin
        previous = -1;
        continue;
      end
      if (previous >= 0 && jobs[previous].cfg[3:0] != push.cfg[3:0] && job > 0
          && scoreboard.job_last_cycle.exists(job - 1) && re.re_end_cycle.exists(first_re)
          && re.re_end_cycle[first_re] < scoreboard.job_last_cycle[job - 1]) begin
        overlaps_seen++;
        note($sformatf("overlaps: job %0d (%0d layers) took its first RE at cycle %0d, job %0d (%0d layers) left at %0d",
                       job, push.cfg[3:0], re.re_end_cycle[first_re], job - 1, jobs[previous].cfg[3:0],
                       scoreboard.job_last_cycle[job - 1]));
      end
      previous = next_push - 1;
      first_re += job_res(push.prb, push.cfg);
    end
    if (first_re != re.re_taken)
      fail($sformatf("overlaps: phase %0d took %0d REs on s_re and its detect jobs hold %0d", phase, re.re_taken,
                     first_re));
  endfunction

  task automatic wait_phase_beats(longint count, longint timeout = 400000);
    longint cycles_start = sys.cycle;
    while (scoreboard.phase_beats < count) begin
      @(posedge sys.clk);
      if (sys.cycle - cycles_start > timeout) begin
        fail($sformatf("phase %0d: %0d of %0d m_llr beats after %0d cycles", phase, scoreboard.phase_beats, count,
                       timeout));
        return;
      end
    end
  endtask

  task automatic run_script();
    foreach (tcase.commands[i]) begin
      host_cmd_t command = tcase.commands[i];
      case (command.op)
        "W": command_write(command.arg0[11:0], command.arg1);
        "R": command_read(command.arg0[11:0], command.arg1, command.arg2);
        "PHASE": if (int'(command.arg0) != early_phase) start_phase(int'(command.arg0));
        "WAIT_DONE": begin
          if (re_after_readback) release_re();
          wait_done(done_timeout);
        end
        "WAIT_BEATS": wait_phase_beats(longint'(command.arg0));
        "WAIT_CYCLES": wait_cycles(int'(command.arg0), command.arg1 != 0);
        "SOFT_RESET": begin
          soft_reset();
          if (early_next) start_early(0);
        end
        "HARD_RESET": begin
          if (early_next) hard_reset_early(int'(command.arg0));
          else begin
            hard_reset(int'(command.arg0));
            first_cycle = 1;
            first_after_rst = 1;
          end
        end
        "EARLY": early_next = 1;
        "HOLD_LLR": sink.hold_forced = 1;
        "RELEASE_LLR": sink.hold_forced = 0;
        "STATUS_WAIT": status_wait(int'(command.arg0), command.arg1 != 0, int'(command.arg2));
        "WAIT_JOB": wait_job(int'(command.arg0));
        "STALL": stall_inputs(int'(command.arg0));
        "WAIT_BUSY": wait_busy(int'(command.arg0), int'(command.arg1), int'(command.arg2));
        "SLOT", "HOLD_CH", "HOLD_RE", "HOLD_APR", "RELEASE_CH", "RELEASE_RE", "RELEASE_APR", "CTX", "CTX_READY",
            "CTX_STATE", "CTX_WATCH", "CTX_REFERENCE", "CTX_RACE", "READBACK_REACH":
        begin
          readback.run(command, phase);
          // The status word comes last in an image, so every word of T and Tinv has been read by then.
          if (command.op == "CTX" && command.arg0[15:12] == 4'd5 && command.arg0[27:16] == '0) begin
            if (readback.check_conditions && lr_en)
              readback.check_reduction(command.arg0, context_layers(command.arg0));
            else void'(readback.check_transform(command.arg0, context_layers(command.arg0)));
          end
        end
        default: fail($sformatf("host command %s not known", command.op));
      endcase
    end
    if (first_cycle) fail("the script ends with a reset, so the first cycle after it was never tested");
    event_irq();
    report();
    readback.report();
  endtask

  // S_RE AFTER THE READBACK
  task automatic release_re();
    if (re.first_cycle >= 0)
      fail($sformatf("phase %0d: s_re took a beat at cycle %0d, before the readback of the phase ended", phase,
                     re.first_cycle));
    re.stalled = 0;
  endtask

  // Layer count of the job of the phase that owns a context
  function automatic int context_layers(logic [31:0] address);
    foreach (tcase.pushes[i]) begin
      push_t push = tcase.pushes[i];
      if (push.phase != phase || push.cfg[24] != address[9]) continue;
      if (address[8:0] >= push.prb[8:0] && address[8:0] < push.prb[8:0] + push.prb[24:16]) return int'(push.cfg[3:0]);
    end
    fail($sformatf("no job of phase %0d owns bank %0d PRB %0d", phase, address[9], address[8:0]));
    return 0;
  endfunction

  // JOB_DONE raises irq only while it is enabled
  task automatic event_irq();
    logic [31:0] value;
    logic [31:0] enables;
    host.read_value(REG_EVENT, value);
    if (!value[0]) return;
    host.read_value(REG_IRQ_ERR_EN, enables);
    host.read_value(REG_ERROR, value);
    if ((value & enables) != 0) return;
    if (sys.irq !== 1'b0) fail("irq high with JOB_DONE set but not enabled");
    host.write_check(REG_IRQ_EVT_EN, 32'h1);
    repeat (2) @(posedge sys.clk);
    if (sys.irq !== 1'b1) fail("irq low with JOB_DONE set and enabled");
    host.write_check(REG_EVENT, 32'h1);
    repeat (2) @(posedge sys.clk);
    if (sys.irq !== 1'b0) fail("irq high after JOB_DONE was cleared");
    host.read_check(REG_EVENT, 0, '1, RESP_OKAY, "EVENT after W1C");
    host.write_check(REG_IRQ_EVT_EN, 32'h0);
  endtask

  // FIGURES
  function automatic void measure_throughput();
    int jobs_in_phase = scoreboard.job_last_cycle.size();
    longint res_after_first = 0;
    int job = 0;
    real cycles_per_re;
    real whole_run;
    foreach (tcase.pushes[i]) begin
      if (tcase.pushes[i].phase != phase) continue;
      if (job > 0 && job < jobs_in_phase) res_after_first += job_res(tcase.pushes[i].prb, tcase.pushes[i].cfg);
      job++;
    end
    whole_run = real'(scoreboard.last_cycle - re.first_cycle) / real'(scoreboard.phase_res);
    $display("FIGURE throughput_run_cycles_per_re=%.3f", whole_run);
    $display("FIGURE throughput_run_res=%0d", scoreboard.phase_res);
    if (jobs_in_phase < 2 || res_after_first == 0) begin
      fail("throughput needs two jobs or more in the measured phase");
      return;
    end
    cycles_per_re = real'(scoreboard.job_last_cycle[jobs_in_phase - 1] - scoreboard.job_last_cycle[0])
        / real'(res_after_first);
    throughput_mres = CLOCK_MHZ / cycles_per_re;
    $display("FIGURE throughput_cycles_per_re=%.3f", cycles_per_re);
    $display("FIGURE throughput_mres_per_s=%.2f", throughput_mres);
    $display("FIGURE throughput_res=%0d", res_after_first);
    if (throughput_mres < TARGET_MRES)
      fail($sformatf("throughput %.2f M RE/s after the first job, the target is %.1f", throughput_mres,
                     TARGET_MRES));
  endfunction

  // RESCORE RATE
  // The rate is the mean interval between the last beats of successive rescored REs, from the first RE to the
  // last, so the first RE's latency stays out of it. The latencies run from the a priori beats taken on s_apr
  // to the m_llr beats of the same job.
  function automatic void measure_rescore();
    int measured = 0;
    foreach (ldpc.jobs[i]) begin
      int tag = int'(ldpc.jobs[i].tag);
      int res = ldpc.jobs[i].res;
      longint out_ends[$];
      longint apr_ends[$];
      longint span;
      longint step_max = 0;
      longint latency_max = 0;
      if (ldpc.jobs[i].phase != phase) continue;
      if (scoreboard.re_end_of_tag.exists(tag)) out_ends = scoreboard.re_end_of_tag[tag];
      if (ldpc.re_end_taken.exists(tag)) apr_ends = ldpc.re_end_taken[tag];
      if (res < 2 || out_ends.size() != res || apr_ends.size() != res || !ldpc.first_taken.exists(tag)) begin
        fail($sformatf("rescore job 0x%02h: %0d REs, %0d rescored and %0d with their a priori LLRs taken", tag, res,
                       out_ends.size(), apr_ends.size()));
        continue;
      end
      span = out_ends[res-1] - out_ends[0];
      for (int re = 0; re < res; re++) begin
        if (re > 0 && out_ends[re] - out_ends[re-1] > step_max) step_max = out_ends[re] - out_ends[re-1];
        if (out_ends[re] - apr_ends[re] > latency_max) latency_max = out_ends[re] - apr_ends[re];
      end
      $display("FIGURE rescore_cycles_per_re %.3f", real'(span) / real'(res - 1));
      $display("FIGURE rescore_res %0d", res);
      $display("FIGURE rescore_span_cycles %0d", span);
      $display("FIGURE rescore_interval_max_cycles %0d", step_max);
      $display("FIGURE rescore_first_beat_latency_cycles %0d",
               scoreboard.first_beat_of_tag[tag] - ldpc.first_taken[tag]);
      $display("FIGURE rescore_first_re_latency_cycles %0d", out_ends[0] - apr_ends[0]);
      $display("FIGURE rescore_re_latency_max_cycles %0d", latency_max);
      measured++;
      if (span > longint'(TARGET_RESCORE_CYCLES) * longint'(res - 1))
        fail($sformatf("rescore job 0x%02h took %0d cycles for %0d RE intervals (%.3f per RE), the target is %0d",
                       tag, span, res - 1, real'(span) / real'(res - 1), TARGET_RESCORE_CYCLES));
    end
    if (measured == 0) fail("no rescore job was measured");
  endfunction

  // Job n of a phase is its push n, so every push of a latency case must be valid. With uniform_latency set,
  // every job after the first of its phase must give all its REs one latency, the same for every job whose
  // REs take as many m_llr beats. The first job is left out because its first REs meet an empty input.
  function automatic void report_job_latency();
    string modulations[4] = '{"QPSK", "16QAM", "64QAM", "256QAM"};
    longint steady[int];  // by beats per RE
    longint range_low[int];
    longint range_high[int];
    foreach (scoreboard.job_latency_count[key]) begin
      int job_phase = key / 65536;
      int job = key % 65536;
      int position = 0;
      int beats;
      longint low = scoreboard.job_latency_min[key];
      longint high = scoreboard.job_latency_max[key];
      logic [31:0] cfg = '0;
      foreach (tcase.pushes[i])
        if (tcase.pushes[i].phase == job_phase) begin
          if (position == job) cfg = tcase.pushes[i].cfg;
          position++;
        end
      beats = job_bytes(cfg) > 32 ? 2 : 1;
      // Two calls, because a concatenated format string is printed as text by the simulator
      $write("FIGURE latency_job phase=%0d job=%0d layers=%0d ports=%0d modulation=%s k=%0d ", job_phase, job,
             cfg[3:0], cfg[8:4], modulations[cfg[13:12]], cfg[19:16]);
      $display("beats=%0d res=%0d min=%0d max=%0d mean=%.2f", beats, scoreboard.job_latency_count[key], low, high,
               real'(scoreboard.job_latency_sum[key]) / real'(scoreboard.job_latency_count[key]));
      if (!range_low.exists(beats) || low < range_low[beats]) range_low[beats] = low;
      if (!range_high.exists(beats) || high > range_high[beats]) range_high[beats] = high;
      if (!uniform_latency || job == 0) continue;
      if (low != high)
        fail($sformatf("latency of job %0d of phase %0d runs from %0d to %0d cycles with REs back to back", job,
                       job_phase, low, high));
      if (!steady.exists(beats)) steady[beats] = high;
      else if (low != steady[beats] || high != steady[beats])
        fail($sformatf("latency of job %0d of phase %0d is %0d to %0d cycles, other jobs of %0d-beat REs take %0d",
                       job, job_phase, low, high, beats, steady[beats]));
    end
    foreach (range_low[beats])
      $display("FIGURE latency_range_cycles beats=%0d min=%0d max=%0d", beats, range_low[beats], range_high[beats]);
    foreach (steady[beats]) $display("FIGURE latency_steady_cycles beats=%0d latency=%0d", beats, steady[beats]);
    if (uniform_latency && steady.size() == 0) fail("no job after the first of its phase to compare latencies");
  endfunction

  function automatic void report();
    if (tcase.measure == "latency") begin
      real mean = scoreboard.latency_count > 0 ? scoreboard.latency_sum / scoreboard.latency_count : 0.0;
      $display("FIGURE latency_max_cycles=%0d", scoreboard.latency_max);
      $display("FIGURE latency_mean_cycles=%.1f", mean);
      $display("FIGURE latency_res=%0d", scoreboard.latency_count);
      if (ch.tlast_cycles.size() > 1) begin
        real interval = real'(ch.tlast_cycles[$] - ch.tlast_cycles[0]) / (ch.tlast_cycles.size() - 1);
        $display("FIGURE matrix_interval_cycles=%.1f", interval);
        if (interval > TARGET_MATRIX_INTERVAL)
          fail($sformatf("s_ch took one matrix every %.1f cycles, the target is %0d", interval,
                         TARGET_MATRIX_INTERVAL));
      end
      report_job_latency();
      if (scoreboard.latency_count == 0) fail("no RE latency was measured");
      if (scoreboard.latency_over > 0)
        fail($sformatf("%0d REs took more than %0d cycles, the longest %0d", scoreboard.latency_over,
                       TARGET_LATENCY, scoreboard.latency_max));
    end
    if (tcase.measure == "throughput" && throughput_mres == 0.0) fail("throughput was never measured");
    if (tcase.sweep) begin
      note($sformatf("cuts: %0d resets by cycle count, %0d with a job's output open on m_llr, %0d inside a matrix",
                     cuts, cuts_output_open, cuts_in_matrix));
      if (cuts_output_open == 0 || cuts_in_matrix == 0)
        fail("the resets by cycle count met no open m_llr output or no partly taken matrix");
    end
    if (tcase.overlaps > 0) begin
      note($sformatf("overlaps: %0d pairs of jobs with different layer counts met in the block", overlaps_seen));
      if (overlaps_seen < tcase.overlaps)
        fail($sformatf("%0d pairs of jobs with different layer counts met in the block, the case asks for %0d",
                       overlaps_seen, tcase.overlaps));
    end
  endfunction
endclass
