class tb_tests;
  tb_env env;
  tb_host host;
  bit hold_figures;  // print the write hold figures of the context store

  function new(tb_env env);
    this.env = env;
    host = env.host;
  endfunction

  // Tests that are not named here run the model case of the same name. A name ending in
  // _backpressure runs its case with a sink that holds m_llr far more than the case asks.
  task automatic run(string name);
    case (name)
      "regs": regs();
      "soft_reset_hold": begin
        env.hold_before_soft_reset = 1;
        script("soft_reset");
      end
      "flush_restart": begin
        env.stale_before_soft_reset = 1;
        script("soft_reset");
      end
      "status_wait": status_wait();
      "carrier_slots": carrier_slots();
      "prep_paced": prep_paced();
      "matrix_lead": matrix_lead();
      "prep_loaded": prep_loaded();
      "credits_full": credits_full();
      "irq_errors": irq_errors();
      "latency_configs": begin
        env.uniform_latency = 1;
        script("latency_configs");
      end
      "iter_status_wait": begin
        env.check_apr_wait = 1;
        script("iter_status_wait");
      end
      "iter_apr_held_credits": begin
        fork
          credits_while_decoding();
        join_none
        script("iter_apr_held_credits");
      end
      // LLR memory read by readback next to a consumer load
      "ctx_readback_loads": begin
        if (env.case_loaded != name && !env.load_case(name)) return;
        env.readback.plan_llr_rereads(env.tcase.commands, 64);
        env.run_script();
      end
      "lll_word_limits": lll_word_limits();
      "lll_equal_columns", "lll_loop_row", "lll_strong_pair", "lll_capped_group", "lll_wide_row_codes",
          "lll_one_cleanup", "lll_d_saturated":
        lll_directed(name);
      "lll_format_limit", "lll_correlated_three", "lll_full_rank_zero": lll_full_rank(name);
      "hard_reset_sweep": hard_reset_sweep();
      "reset_first_cycle": script("reset_first_cycle");
      "status_edges": status_edges();
      default: begin
        env.extra_backpressure = is_backpressure(name);
        script(case_name(name));
      end
    endcase
  endtask

  static function automatic bit is_backpressure(string name);
    return name.len() > 13 && name.substr(name.len() - 13, name.len() - 1) == "_backpressure";
  endfunction

  // The case that run() loads for a test, which also gives the length of the first reset
  static function automatic string case_name(string name);
    case (name)
      "regs": return "";
      "soft_reset_hold", "flush_restart": return "soft_reset";
      "status_wait": return "single_layer_qpsk";
      "credits_full": return "random_mixed_b";
      default: return is_backpressure(name) ? name.substr(0, name.len() - 14) : name;
    endcase
  endfunction

  // REDUCTION AT THE WORD LIMITS
  // Each phase prepares one context of the same channel, reads it back whole with s_re held, and then sends
  // the job's REs. Every imaged context must meet the size and Lovasz conditions as read back, and no OVERFLOW
  // is allowed. The port rows that a job ignores go out as zeros rather than the model's random codes.
  task automatic lll_word_limits();
    if (!env.load_case("lll_word_limits")) return;
    zero_ignored_ports();
    env.re_after_readback = 1;
    env.readback.check_conditions = 1;
    env.readback.overflow_allowed = 0;
    env.run_script();
    if (env.readback.contexts_conditioned != env.tcase.pushes.size())
      fail($sformatf("conditions checked on %0d contexts of %0d jobs", env.readback.contexts_conditioned,
                     env.tcase.pushes.size()));
  endtask

  // DIRECTED REDUCTION CHANNELS
  // One job alone from reset, read back whole with s_re held, then its REs. The conditions are checked on R as
  // read back with the exemptions of the numerics note, and the status word must equal the model's, so these
  // tests allow OVERFLOW where the model has it.
  task automatic lll_directed(string name);
    if (!env.load_case(name)) return;
    env.re_after_readback = 1;
    env.readback.check_conditions = 1;
    env.run_script();
    if (env.readback.contexts_conditioned != env.tcase.pushes.size())
      fail($sformatf("conditions checked on %0d contexts of %0d jobs", env.readback.contexts_conditioned,
                     env.tcase.pushes.size()));
  endtask

  // FULL-RANK REDUCTION CHANNELS
  // As lll_directed, but the basis must not count as singular and the status must read neither CAP nor
  // OVERFLOW, whatever the model expects, so both conditions hold without an excuse.
  task automatic lll_full_rank(string name);
    env.readback.overflow_allowed = 0;
    env.readback.cap_allowed = 0;
    env.readback.singular_allowed = 0;
    lll_directed(name);
  endtask

  // Every phase must hold a single job whose matrices follow each other without framing errors.
  function automatic void zero_ignored_ports();
    int beat_in_matrix = 0;
    int zeroed = 0;
    foreach (env.tcase.ch_beats[i]) begin
      int ports = -1;
      int count = 0;
      foreach (env.tcase.pushes[j])
        if (env.tcase.pushes[j].phase == env.tcase.ch_beats[i].phase) begin
          ports = int'(env.tcase.pushes[j].cfg[8:4]);
          count++;
        end
      if (count != 1) begin
        fail($sformatf("phase %0d has %0d jobs, expected one", env.tcase.ch_beats[i].phase, count));
        return;
      end
      if (beat_in_matrix > ports) begin
        env.tcase.ch_beats[i].data = '0;
        zeroed++;
      end
      beat_in_matrix = env.tcase.ch_beats[i].last ? 0 : beat_in_matrix + 1;
    end
    note($sformatf("s_ch: %0d beats of ignored ports sent as zeros", zeroed));
  endfunction

  // HARD RESET SWEEP
  // The sources add no random gaps and the sink no long holds, so a reset a given number of cycles after the
  // phase's first s_ch or m_llr beat meets nearly the same point of its work in every phase.
  task automatic hard_reset_sweep();
    env.gap_limit = 0;
    if (!env.load_case("hard_reset_sweep")) return;
    env.sink.backpressure(env.tcase.ready_percent);
    env.run_script();
  endtask

  // A case whose first phase is presented through the power-up reset is loaded by then.
  task automatic script(string case_name);
    if (env.case_loaded != case_name && !env.load_case(case_name)) return;
    env.run_script();
  endtask

  // Settings that must hold from the power-up reset on
  task automatic setup(string name);
    case (name)
      // FIRST CYCLE AFTER EVERY RESET
      // Every stream presents its beats through each reset and runs at full rate after it, s_ch at one matrix
      // per target interval, so every context is timed against the limit. The host adds no delays, so the
      // first push follows each reset as closely as the register interface allows.
      "reset_first_cycle": begin
        env.ch_matrix_period = TARGET_MATRIX_INTERVAL;
        env.gap_limit = 0;
        host.max_delay = 0;
      end
      default: ;
    endcase
  endtask

  // FULL CARRIER
  // The channel estimator delivers one matrix per target interval over both slots. s_re sends whenever it is
  // ready, and m_llr is never held.
  task automatic carrier_slots();
    env.ch_matrix_period = TARGET_MATRIX_INTERVAL;
    env.done_timeout = 2000000;
    script("carrier_slots");
    foreach (env.scoreboard.job_last_cycle[job])
      note($sformatf("carrier: job %0d left m_llr at cycle %0d", job, env.scoreboard.job_last_cycle[job]));
    if (env.throughput_mres > 0.0) begin
      $display("FIGURE carrier_cycles_per_re %.3f", CLOCK_MHZ / env.throughput_mres);
      $display("FIGURE carrier_mres_per_s %.2f", env.throughput_mres);
    end
  endtask

  // PACED CONTEXT PREPARATION
  // Matrices that need many swaps arrive at the target interval, so every context is timed against the limit.
  task automatic prep_paced();
    env.ch_matrix_period = TARGET_MATRIX_INTERVAL;
    script("prep_paced");
  endtask

  // MATRIX LEAD
  // Matrices of cap-heavy channels, the slowest to prepare, come at the target interval, and the first RE of
  // each PRB is presented MATRIX_LEAD cycles after the last s_ch beat of its matrix (+matrix_lead=N to try
  // another lead). Each job is one PRB of 84 REs, which s_re takes in one target interval, so the lead stays
  // the same from PRB to PRB. No RE admission may wait for its context.
  localparam int MATRIX_LEAD = 1100;

  task automatic matrix_lead();
    env.ch_matrix_period = TARGET_MATRIX_INTERVAL;
    env.re_lead = MATRIX_LEAD;
    void'($value$plusargs("matrix_lead=%d", env.re_lead));
    script("matrix_lead");
    $display("FIGURE lead_context_wait_slots=%0d", tb_env::context_wait_slots);
    $display("FIGURE lead_runs_waited=%0d", tb_env::runs_waited);
    if (tb_env::ready_admit_min >= 0)
      $display("FIGURE lead_ready_to_admission_cycles min=%0d max=%0d", tb_env::ready_admit_min,
               tb_env::ready_admit_max);
    if (tb_env::runs_admitted == 0) fail("lead: the admission monitor saw no PRB run admitted");
    else if (tb_env::context_wait_slots > 0)
      fail($sformatf("lead: %0d of %0d PRB runs waited for their context from run %0d on, %0d admission slots lost",
                     tb_env::runs_waited, tb_env::runs_admitted, tb_env::first_waited_run,
                     tb_env::context_wait_slots));
  endtask

  // PREPARATION UNDER LOADS
  // The channel source offers each job's matrices as their bank comes up, so contexts are prepared while
  // detection loads the other bank every 48 cycles. Matrices follow at 337 cycles, one more than the target
  // interval and not a multiple of 48, so successive contexts meet the rotation, tree, LLR and transform reads
  // at different phases. s_re has no gaps beyond the case's own, which keeps the loads dense.
  task automatic prep_loaded();
    env.ch_bank_wait = 1;
    env.ch_matrix_period = TARGET_MATRIX_INTERVAL + 1;
    env.gap_limit = 0;
    hold_figures = 1;
    script("prep_loaded");
  endtask

  // ALL CREDITS IN EGRESS
  // m_llr is held until the block has taken at least 64 REs more than it has sent and then none for 100 cycles
  // with an s_re beat offered, and then for 300 cycles more, which drains the pipeline into the result buffer.
  // s_re must stay stalled over those 300 cycles, which shows that admission stops once egress holds every
  // credit.
  localparam int RE_CREDITS = 64;

  task automatic credits_full();
    fork
      hold_until_full(1);
    join_none
    script("random_mixed_b");
  endtask

  task automatic hold_until_full(int holds);
    for (int hold = 0; hold < holds; hold++) begin
      longint hold_start;
      longint in_block;
      while (!env.llr_vif.tvalid) @(posedge env.sys.clk);
      hold_start = env.sys.cycle;
      env.sink.hold_forced = 1;
      forever begin
        longint quiet_from = env.sys.cycle;
        in_block = env.re.re_taken - env.scoreboard.phase_res;
        while (env.re.re_taken - env.scoreboard.phase_res == in_block && env.re.holding
               && env.sys.cycle - quiet_from < 100)
          @(posedge env.sys.clk);
        if (env.sys.cycle - quiet_from >= 100 && in_block >= RE_CREDITS) break;
        @(posedge env.sys.clk);
        if (env.sys.cycle - hold_start > 5000) begin
          fail($sformatf("s_re not stalled 5000 cycles into an m_llr hold, %0d REs taken and not sent", in_block));
          env.sink.hold_forced = 0;
          return;
        end
      end
      repeat (300) @(posedge env.sys.clk);
      if (env.re.re_taken - env.scoreboard.phase_res != in_block)
        fail($sformatf("s_re took %0d REs after it stalled with every credit used",
                       env.re.re_taken - env.scoreboard.phase_res - in_block));
      note($sformatf("credits: m_llr held for %0d cycles from cycle %0d, s_re stalled with %0d REs taken and not sent",
                     env.sys.cycle - hold_start, hold_start, in_block));
      env.sink.hold_forced = 0;
      repeat (2000) @(posedge env.sys.clk);
    end
  endtask

  // CREDITS TAKEN BEHIND A RESCORE JOB
  // The decoder model holds the a priori LLRs of the case's rescore job past the first beat of its second
  // detect job and then decodes for 400 cycles. By the end of that time the REs taken behind the rescore job
  // must hold every credit, with s_re stalled on a presented beat.
  task automatic credits_while_decoding();
    longint in_block;
    while (!env.ldpc.decoding) @(posedge env.sys.clk);
    while (env.ldpc.decoding) @(posedge env.sys.clk);
    in_block = env.re.re_taken - env.scoreboard.phase_res;
    note($sformatf("credits: decoding ended at cycle %0d with %0d REs taken and not sent, s_re stalled %0b",
                   env.sys.cycle, in_block, env.re.holding && !env.re.vif.tready));
    if (in_block < RE_CREDITS || !(env.re.holding && !env.re.vif.tready))
      fail($sformatf("decoding ended with %0d REs taken and not sent and s_re not stalled, expected %0d or more",
                     in_block, RE_CREDITS));
  endtask

  // IRQ FROM ERRORS
  // Every ERROR bit is enabled but CH_LATE_LAST, so a phase that sets only that bit must leave irq low.
  task automatic irq_errors();
    env.irq_error_enable = 32'hFFF & ~(32'(1) << ERR_CH_LATE_LAST);
    host.write_check(REG_IRQ_ERR_EN, env.irq_error_enable);
    env.check_irq = 1;
    script("irq_errors");
  endtask

  // WAIT STATUS
  // After a few finished jobs, a pushed job whose matrices have not come must show that it waits on s_ch.
  task automatic status_wait();
    logic [31:0] value;
    bit seen = 0;
    script("single_layer_qpsk");
    host.write_check(REG_JOB_PRB, 32'h0001_0000);
    host.write_check(REG_JOB_CFG, 32'h1001_1011);
    host.write_check(REG_JOB_TAG, 32'h77);
    host.write_check(REG_JOB_PUSH, 32'h1);
    for (int poll = 0; poll < 20 && !seen; poll++) begin
      host.status(value);
      seen = (value[6:4] == 3'd1);
    end
    if (!seen) fail($sformatf("STATUS waits on %0d with a job short of its matrices, expected 1 (s_ch)", value[6:4]));
  endtask

  // WAIT CODE AT EACH EDGE
  // The oldest job is brought to one wait at a time: s_ch in the middle of its second matrix with an RE of that
  // PRB presented, s_re with its contexts READY, m_llr once it has taken all its input, and s_apr for a rescore
  // job of unwritten entries. The stream is then released for a single beat, or m_llr_tready raised for a
  // single cycle, and a STATUS read is placed with its AR handshake one edge before that beat and zero to two
  // edges after it. Each read must return the code that the ports of its cycle give (STATUS_WAIT_DELAY).
  localparam int EdgeCh = 0;
  localparam int EdgeRe = 1;
  localparam int EdgeApr = 2;
  localparam int EdgeLlr = 3;
  localparam int EdgeOffsets = 4;  // AR handshakes from one edge before the pulse to two after it

  typedef struct packed {
    logic in_reset;  // rst_n low in this cycle or the one before
    logic ch_valid;
    logic ch_ready;
    logic re_valid;
    logic re_ready;
    logic apr_valid;
    logic apr_ready;
    logic llr_valid;
    logic llr_ready;
  } port_sample_t;

  port_sample_t port_samples[longint];
  bit sampling = 1;
  int edge_reads;
  int edge_offsets_seen[4][EdgeOffsets];

  task automatic sample_ports();
    logic previous_rst_n = env.sys.rst_n;
    while (sampling) begin
      @(posedge env.sys.clk);
      port_samples[env.sys.cycle] = '{!env.sys.rst_n || !previous_rst_n, env.ch.vif.tvalid, env.ch.vif.tready,
                                      env.re.vif.tvalid, env.re.vif.tready, env.apr_vif.tvalid,
                                      env.apr_vif.tready, env.llr_vif.tvalid, env.llr_vif.tready};
      previous_rst_n = env.sys.rst_n;
    end
  endtask

  static function automatic string edge_name(int stream);
    case (stream)
      EdgeCh: return "s_ch";
      EdgeRe: return "s_re";
      EdgeApr: return "s_apr";
      default: return "m_llr";
    endcase
  endfunction

  // The codes that the interface note allows in a cycle of each wait. A stream that presents no beat is waited
  // on while its ready is high. With its ready low the block takes no beat anyway, so the code may also be 0.
  // While the second matrix streams in with an RE of its PRB presented, the job waits on none of the streams or
  // on its context. The code is 0 in a cycle in which the block is in reset.
  static function automatic bit code_allowed(int stream, port_sample_t sample, int code);
    if (sample.in_reset) return code == 0;
    case (stream)
      EdgeCh: return sample.ch_valid ? (code == 0 || code == 4) : (code == 1 || (!sample.ch_ready && code == 0));
      EdgeRe: return sample.re_valid ? code == 0 : (code == 2 || (!sample.re_ready && code == 0));
      EdgeApr: return sample.apr_valid ? code == 0 : (code == 3 || (!sample.apr_ready && code == 0));
      default: return code == ((sample.llr_valid && !sample.llr_ready) ? 5 : 0);
    endcase
  endfunction

  static function automatic string sample_text(port_sample_t sample);
    return $sformatf("valid and ready s_ch %0b%0b s_re %0b%0b s_apr %0b%0b m_llr %0b%0b%s", sample.ch_valid,
                     sample.ch_ready, sample.re_valid, sample.re_ready, sample.apr_valid, sample.apr_ready,
                     sample.llr_valid, sample.llr_ready, sample.in_reset ? " in reset" : "");
  endfunction

  function automatic void set_stall(int stream, bit stall);
    case (stream)
      EdgeCh: env.ch.stalled = stall;
      EdgeRe: env.re.stalled = stall;
      EdgeApr: env.ldpc.stalled = stall;
      default: env.sink.hold_forced = stall;
    endcase
  endfunction

  // One beat or one ready cycle, with the STATUS read's AR handshake at the given edge from the pulse. The
  // pulse edge is the first that samples the released valid or ready high.
  task automatic edge_pulse(int stream, int offset);
    logic [31:0] status;
    logic [1:0] response;
    longint pulse_edge;
    longint target;
    int code;
    @(negedge env.sys.clk);
    pulse_edge = env.sys.cycle + 1;
    set_stall(stream, 0);
    fork
      begin
        @(negedge env.sys.clk);
        set_stall(stream, 1);
      end
      begin
        repeat (offset + 1) @(negedge env.sys.clk);
        host.read(REG_STATUS, status, response, 0);
      end
    join
    repeat (2) @(posedge env.sys.clk);
    code = int'(status[6:4]);
    target = host.last_ar_cycle - STATUS_WAIT_DELAY;
    edge_reads++;
    if (response !== RESP_OKAY) fail($sformatf("edges: STATUS read answered %b", response));
    if (host.last_ar_cycle - pulse_edge >= -1 && host.last_ar_cycle - pulse_edge < EdgeOffsets - 1)
      edge_offsets_seen[stream][host.last_ar_cycle - pulse_edge + 1]++;
    if (!port_samples.exists(target)) begin
      fail($sformatf("edges: no port sample for cycle %0d", target));
      return;
    end
    if (!code_allowed(stream, port_samples[target], code))
      fail($sformatf({"edges: %s wait, STATUS read with AR at cycle %0d (%0d from the pulse) gave code %0d, ",
                      "with %s at cycle %0d; codes of cycles %0d to %0d by the ports: %s"}, edge_name(stream),
                     host.last_ar_cycle, host.last_ar_cycle - pulse_edge, code, sample_text(port_samples[target]),
                     target, host.last_ar_cycle - 2, host.last_ar_cycle + 2, allowed_codes(stream,
                     host.last_ar_cycle)));
    else
      note($sformatf("edges: %s wait, AR at cycle %0d (%0d from the pulse), code %0d, %s", edge_name(stream),
                     host.last_ar_cycle, host.last_ar_cycle - pulse_edge, code, sample_text(port_samples[target])));
  endtask

  function automatic string allowed_codes(int stream, longint around);
    string text = "";
    for (longint cycle = around - 2; cycle <= around + 2; cycle++) begin
      string codes = "";
      if (!port_samples.exists(cycle)) continue;
      for (int code = 0; code < 8; code++)
        if (code_allowed(stream, port_samples[cycle], code)) codes = {codes, $sformatf("%0d", code)};
      text = {text, $sformatf(" %0d:%s", cycle, codes)};
    end
    return text;
  endfunction

  // Two pulses at each offset, then the stream is left free.
  task automatic edge_sweep(int stream);
    for (int pulse = 0; pulse < 2 * EdgeOffsets; pulse++) begin
      repeat (12) @(posedge env.sys.clk);
      edge_pulse(stream, pulse % EdgeOffsets - 1);
    end
    repeat (12) @(posedge env.sys.clk);
    set_stall(stream, 0);
  endtask

  // Stops a source after the given beats of the phase, with the last of them taken.
  task automatic stall_after(tb_source source, longint beats);
    longint start = env.sys.cycle;
    while (source.beats_taken - source.phase_first_beat < beats - 1
           || (!source.holding && source.beats_taken - source.phase_first_beat < beats)) begin
      @(negedge env.sys.clk);
      if (env.sys.cycle - start > 20000) begin
        fail($sformatf("edges: %s took %0d of %0d beats in 20000 cycles", source.name,
                       source.beats_taken - source.phase_first_beat, beats));
        return;
      end
    end
    source.stalled = 1;
  endtask

  task automatic status_edges();
    if (!env.load_case("status_edges")) return;
    env.gap_limit = 0;
    env.ldpc.stalled = 1;
    fork
      sample_ports();
      status_edges_control();
    join_none
    env.run_script();

    // The sampling stops when the control steps end, which the script cannot end before.
    while (sampling) @(posedge env.sys.clk);
  endtask

  task automatic status_edges_control();
    longint start;

    // S_CH: MATRIX 0 AND 8 BEATS OF MATRIX 1
    while (env.phase != 0) @(posedge env.sys.clk);
    fork
      stall_after(env.ch, MATRIX_BEATS + 8);
    join_none
    start = env.sys.cycle;
    while (!(env.re.re_taken >= 12 && env.re.holding && !env.re.vif.tready && !env.ch.holding && env.ch.stalled)) begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - start > 20000) begin
        fail("edges: s_re never stalled on the second PRB with s_ch stopped in its matrix");
        sampling = 0;
        return;
      end
    end
    repeat (30) @(posedge env.sys.clk);
    edge_sweep(EdgeCh);

    // S_RE: CONTEXTS READY, STOPPED AFTER 30 RES
    fork
      stall_after(env.re, 60);
    join_none
    start = env.sys.cycle;
    while (!(env.re.beats_taken - env.re.phase_first_beat == 60 && env.re.stalled && !env.re.holding)) begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - start > 20000) begin
        fail("edges: s_re did not stop after 30 REs");
        sampling = 0;
        return;
      end
    end
    edge_sweep(EdgeRe);

    // M_LLR: ALL INPUT TAKEN
    start = env.sys.cycle;
    while (env.re.re_taken < 48) begin
      @(negedge env.sys.clk);
      if (env.sys.cycle - start > 20000) begin
        fail("edges: s_re did not take the job's 48 REs");
        sampling = 0;
        return;
      end
    end
    env.sink.hold_forced = 1;
    repeat (100) @(posedge env.sys.clk);
    if (!env.llr_vif.tvalid) fail("edges: no m_llr beat held once the job took all its input");
    edge_sweep(EdgeLlr);

    // S_APR: RESCORE JOB OLDEST
    if (env.iter_en) begin
      start = env.sys.cycle;
      while (!env.scoreboard.job_last_cycle.exists(0) || env.ldpc.queue.size() == 0) begin
        @(posedge env.sys.clk);
        if (env.sys.cycle - start > 20000) begin
          fail("edges: the detect job never left, or the rescore job's a priori LLRs never came");
          sampling = 0;
          return;
        end
      end
      repeat (30) @(posedge env.sys.clk);
      edge_sweep(EdgeApr);
    end
    env.ldpc.stalled = 0;

    // READS AT EVERY OFFSET
    for (int stream = 0; stream < 4; stream++) begin
      string counts = "";
      if (stream == EdgeApr && !env.iter_en) continue;
      for (int offset = 0; offset < EdgeOffsets; offset++) begin
        counts = {counts, $sformatf(" %0d", edge_offsets_seen[stream][offset])};
        if (edge_offsets_seen[stream][offset] == 0)
          fail($sformatf("edges: no STATUS read of the %s wait with its AR %0d edges from a pulse", edge_name(stream),
                         offset - 1));
      end
      note($sformatf("edges: %s wait, reads at -1, 0, 1 and 2 edges from a pulse:%s", edge_name(stream), counts));
    end
    note($sformatf("edges: %0d STATUS reads checked against the ports", edge_reads));
    sampling = 0;
  endtask

  // REGISTERS
  task automatic regs();
    logic [31:0] build = {16'(env.num_prb), 14'd0, 1'(env.iter_en), 1'(env.lr_en)};
    logic [11:0] unmapped[7] = '{12'h03C, 12'h054, 12'h058, 12'h05C, 12'h06C, 12'h100, 12'hFFC};
    logic [11:0] read_only[11] = '{REG_ID, REG_BUILD, REG_STATUS, REG_JOB_LAST, REG_CNT_RE_IN, REG_CNT_RE_OUT,
                                   REG_CNT_MATRIX, REG_CNT_JOB_DONE, REG_CNT_LLL_CAP, REG_CTX_STATE, REG_JOB_PUSH};
    logic [11:0] rw_address[8] = '{REG_IRQ_ERR_EN, REG_IRQ_EVT_EN, REG_JOB_PRB, REG_JOB_CFG, REG_JOB_LLL,
                                   REG_JOB_WIN, REG_JOB_TAG, REG_CTX_ADDR};
    logic [31:0] rw_mask[8] = '{32'h0000_0FFF, 32'h0000_0001, 32'h01FF_01FF, 32'hF13F_31FF, 32'h0000_00FF,
                                32'h0000_07FF, 32'h0000_00FF, 32'h0FFF_F3FF};
    logic [31:0] rw_reset[8] = '{0, 0, 0, 0, 16, 0, 0, 0};
    logic [31:0] read_only_value[11];

    // RESET VALUES
    host.read_check(REG_ID, ID_VALUE, '1, RESP_OKAY, "ID");
    host.read_check(REG_BUILD, build, '1, RESP_OKAY, "BUILD");
    host.read_check(REG_CTRL, 0, '1, RESP_OKAY, "CTRL");
    host.read_check(REG_STATUS, 32'h4, '1, RESP_OKAY, "STATUS");
    host.read_check(REG_ERROR, 0, '1, RESP_OKAY, "ERROR");
    host.read_check(REG_EVENT, 0, '1, RESP_OKAY, "EVENT");
    host.read_check(REG_JOB_PUSH, 0, '1, RESP_OKAY, "JOB_PUSH");
    host.read_check(REG_JOB_LAST, 0, '1, RESP_OKAY, "JOB_LAST");
    for (int i = 0; i < 5; i++) host.read_check(REG_CNT_RE_IN + 12'(4 * i), 0, '1, RESP_OKAY, "counter");
    foreach (rw_address[i]) host.read_check(rw_address[i], rw_reset[i], '1, RESP_OKAY, "reset value");
    host.read_check(REG_CTX_STATE, CTX_FREE, 32'h3, RESP_OKAY, "CTX_STATE of bank 0 PRB 0");
    host.write_check(REG_CTX_ADDR, (32'h1 << 9) | 32'(env.num_prb - 1));
    host.read_check(REG_CTX_STATE, CTX_FREE, 32'h3, RESP_OKAY, "CTX_STATE of bank 1 last PRB");
    if (env.sys.irq !== 1'b0) fail("irq high after reset");

    // READ-WRITE FIELDS
    foreach (rw_address[i]) begin
      host.write_check(rw_address[i], 32'hFFFF_FFFF);
      host.read_check(rw_address[i], rw_mask[i], '1, RESP_OKAY, "after writing ones");
      host.write_check(rw_address[i], 32'h5A5A_A5A5);
      host.read_check(rw_address[i], 32'h5A5A_A5A5 & rw_mask[i], '1, RESP_OKAY, "after writing a pattern");
      host.write_check(rw_address[i], 32'h0000_0000, 4'b0101);
      host.read_check(rw_address[i], 32'h5A00_A500 & rw_mask[i], '1, RESP_OKAY, "after a write of bytes 0 and 2");
      host.write_check(rw_address[i], 32'hFFFF_FFFF, 4'b1000);
      host.read_check(rw_address[i], 32'hFF00_A500 & rw_mask[i], '1, RESP_OKAY, "after a write of byte 3");
      host.write_check(rw_address[i], rw_reset[i]);
    end
    host.write_check(REG_CTRL, 32'hFFFF_FFFC);
    host.read_check(REG_CTRL, 0, '1, RESP_OKAY, "CTRL after a write without its action bits");
    host.read_check(REG_STATUS, 32'h4, '1, RESP_OKAY, "STATUS after writing CTRL");

    // READ-ONLY REGISTERS
    foreach (read_only[i]) host.read_value(read_only[i], read_only_value[i]);
    foreach (read_only[i]) begin
      if (read_only[i] == REG_JOB_PUSH) continue;
      host.write_check(read_only[i], 32'hFFFF_FFFF);
      host.read_check(read_only[i], read_only_value[i], '1, RESP_OKAY, "after a write to a read-only register");
    end
    host.read_check(REG_STATUS, 32'h4, '1, RESP_OKAY, "STATUS");

    // UNMAPPED ADDRESSES
    foreach (unmapped[i]) begin
      host.read_check(unmapped[i], 0, '1, RESP_SLVERR, "unmapped");
      host.write_check(unmapped[i], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
      host.read_check(unmapped[i], 0, '1, RESP_SLVERR, "unmapped after a write");
    end
    host.read_check(REG_ERROR, 0, '1, RESP_OKAY, "ERROR after unmapped accesses");

    same_cycle_read_write();
    descriptor_errors();
    error_w1c_and_irq();
    table_full();
  endtask

  // A read and a write of one register accepted together: the read returns the old value.
  task automatic same_cycle_read_write();
    logic [31:0] data;
    logic [1:0] read_response;
    logic [1:0] write_response;
    host.write_check(REG_JOB_TAG, 32'h11);
    fork
      host.write(REG_JOB_TAG, 32'h22, 4'hF, write_response, 0, 0);
      host.read(REG_JOB_TAG, data, read_response, 0);
    join
    if (write_response !== RESP_OKAY || read_response !== RESP_OKAY) fail("JOB_TAG read and write not OKAY");
    note($sformatf("JOB_TAG read taken at cycle %0d, write at cycle %0d, read gave 0x%02h", host.last_ar_cycle,
                   host.last_write_accept_cycle, data));
    if (host.last_ar_cycle <= host.last_write_accept_cycle && data !== 32'h11)
      fail($sformatf("JOB_TAG read taken with or before the write gave 0x%08h, expected the old 0x11", data));
    if (data !== 32'h11 && data !== 32'h22) fail($sformatf("JOB_TAG read 0x%08h during a write", data));
    host.read_check(REG_JOB_TAG, 32'h22, '1, RESP_OKAY, "JOB_TAG after the write");
    host.write_check(REG_JOB_TAG, 0);
  endtask

  function automatic job_entry_t valid_job();
    job_entry_t entry;
    entry.prb = {7'd0, 9'd1, 7'd0, 9'd0};
    entry.cfg = {4'd1, 3'd0, 1'b0, 2'd0, 2'd0, 4'd4, 2'd0, 2'd1, 3'd0, 5'd4, 4'd2};
    entry.tag = 8'h5C;
    return entry;
  endfunction

  // irq must follow the push errors and the enables that the register test last wrote, which are clear
  // when the push checks start
  logic [31:0] push_error_enable = 0;

  task automatic expect_irq(logic [31:0] error, string what);
    bit wanted = (error & push_error_enable) != 0;
    repeat (2) @(posedge env.sys.clk);
    if (env.sys.irq !== wanted)
      fail($sformatf("%s: irq %0b with ERROR 0x%03h and IRQ_ERR_EN 0x%03h", what, env.sys.irq, error[11:0],
                     push_error_enable[11:0]));
  endtask

  task automatic expect_push(job_entry_t entry, logic [31:0] error, string what);
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] last_before;
    host.status(status_before);
    host.read_value(REG_JOB_LAST, last_before);
    host.push(entry);
    host.read_check(REG_ERROR, error, '1, RESP_OKAY, what);
    expect_irq(error, what);
    host.status(status_after);
    if (error != 0) begin
      if (status_after[25:16] != status_before[25:16]) fail($sformatf("%s: job count changed", what));
      host.read_check(REG_JOB_LAST, last_before, '1, RESP_OKAY, {what, ": JOB_LAST"});
      host.write_check(REG_ERROR, error);
      host.read_check(REG_ERROR, 0, '1, RESP_OKAY, {what, ": ERROR after clearing"});
      expect_irq(0, {what, ": after clearing"});
    end else begin
      if (status_after[25:16] != status_before[25:16] + 1) fail($sformatf("%s: job count did not grow", what));
      host.read_check(REG_JOB_LAST, 32'h8000_0000, 32'h8000_0000, RESP_OKAY, {what, ": JOB_LAST"});
    end
  endtask

  task automatic descriptor_errors();
    job_entry_t entry;
    logic [31:0] invalid = 32'(1 << ERR_DESC_INVALID);
    int prb_counts[$] = '{0, 2, 1};
    int first_prbs[$] = '{0, env.num_prb - 1, env.num_prb};

    foreach (prb_counts[i]) begin
      entry = valid_job();
      entry.prb[24:16] = 9'(prb_counts[i]);
      entry.prb[8:0] = 9'(first_prbs[i]);
      expect_push(entry, invalid, $sformatf("first PRB %0d, %0d PRBs", first_prbs[i], prb_counts[i]));
    end
    for (int field = 0; field < 9; field++) begin
      entry = valid_job();
      case (field)
        0: entry.cfg[31:28] = 0;  // symbols
        1: entry.cfg[31:28] = 15;
        2: entry.cfg[3:0] = 0;  // layers
        3: entry.cfg[3:0] = 9;
        4: entry.cfg[8:4] = 0;  // ports
        5: entry.cfg[8:4] = 17;
        6: entry.cfg[19:16] = 0;  // K
        7: entry.cfg[19:16] = 9;
        default: entry.cfg[21:20] = 3;  // pass type
      endcase
      expect_push(entry, invalid, $sformatf("JOB_CFG 0x%08h", entry.cfg));
    end
    entry = valid_job();
    entry.cfg[3:0] = 5;
    entry.cfg[8:4] = 4;
    expect_push(entry, invalid, "more layers than ports");
    if (!env.iter_en) begin
      for (int pass = 1; pass <= 2; pass++) begin
        entry = valid_job();
        entry.cfg[21:20] = 2'(pass);
        expect_push(entry, invalid, $sformatf("pass type %0d without the iterative pass", pass));
      end
    end
    // The window wraps, so only the RE count of a store or rescore job is limited.
    host.write_check(REG_JOB_WIN, 2048 - 12);
    for (int pass = 1; pass <= 2; pass++) begin
      entry = valid_job();
      entry.cfg[21:20] = 2'(pass);
      entry.prb[24:16] = 57;
      entry.cfg[31:28] = 3;
      expect_push(entry, invalid, $sformatf("pass type %0d over 2048 REs", pass));
    end
    host.write_check(REG_JOB_WIN, 0);
    host.read_check(REG_STATUS, 32'h4, '1, RESP_OKAY, "STATUS after rejected pushes");
  endtask

  task automatic error_w1c_and_irq();
    job_entry_t entry = valid_job();
    entry.cfg[3:0] = 0;
    host.write_check(REG_IRQ_ERR_EN, 32'h1);
    repeat (2) @(posedge env.sys.clk);
    if (env.sys.irq !== 1'b0) fail("irq high with an enable and no error");
    host.push(entry);
    host.read_check(REG_ERROR, 32'h1, '1, RESP_OKAY, "DESC_INVALID");
    if (env.sys.irq !== 1'b1) fail("irq low with DESC_INVALID set and enabled");
    host.write_check(REG_ERROR, 32'h0);
    host.read_check(REG_ERROR, 32'h1, '1, RESP_OKAY, "ERROR after writing 0");
    host.write_check(REG_ERROR, 32'hFFFF_FFFE);
    host.read_check(REG_ERROR, 32'h1, '1, RESP_OKAY, "ERROR after writing 1 to other bits");
    host.write_check(REG_ERROR, 32'h1, 4'b0010);
    host.read_check(REG_ERROR, 32'h1, '1, RESP_OKAY, "ERROR after a write with byte 0 not strobed");
    host.write_check(REG_IRQ_ERR_EN, 32'h0);
    repeat (2) @(posedge env.sys.clk);
    if (env.sys.irq !== 1'b0) fail("irq high with the enable cleared");
    host.write_check(REG_IRQ_ERR_EN, 32'h1);
    repeat (2) @(posedge env.sys.clk);
    if (env.sys.irq !== 1'b1) fail("irq low after the enable was set again");
    host.write_check(REG_ERROR, 32'h1);
    host.read_check(REG_ERROR, 32'h0, '1, RESP_OKAY, "ERROR after W1C");
    repeat (2) @(posedge env.sys.clk);
    if (env.sys.irq !== 1'b0) fail("irq high after ERROR was cleared");
    host.write_check(REG_IRQ_ERR_EN, 32'h0);
    host.read_check(REG_EVENT, 0, '1, RESP_OKAY, "EVENT");
  endtask

  // Fills the job table with jobs whose beats are never sent, then empties it by soft reset.
  task automatic table_full();
    job_entry_t entry = valid_job();
    logic [31:0] status;
    logic [31:0] value;
    entry.prb = {7'd0, 9'd1, 7'd0, 9'(env.num_prb - 1)};
    entry.cfg = {4'd14, 3'd0, 1'b1, 2'd0, 2'd0, 4'd8, 2'd0, 2'd3, 3'd0, 5'd8, 4'd8};
    expect_push(entry, 0, "boundary job");
    host.read_check(REG_JOB_PRB, entry.prb, '1, RESP_OKAY, "JOB_PRB kept after a push");
    host.read_check(REG_JOB_CFG, entry.cfg, '1, RESP_OKAY, "JOB_CFG kept after a push");
    host.read_check(REG_JOB_TAG, entry.tag, '1, RESP_OKAY, "JOB_TAG kept after a push");
    for (int i = 1; i < env.job_depth; i++) host.write_check(REG_JOB_PUSH, 32'h0);
    host.read_check(REG_ERROR, 0, '1, RESP_OKAY, "ERROR with the table just full");
    host.status(status);
    if (status[25:16] != 10'(env.job_depth) || !status[3] || status[2])
      fail($sformatf("STATUS 0x%08h with %0d jobs queued", status, env.job_depth));
    host.read_value(REG_JOB_LAST, value);
    if (!value[31]) fail("JOB_LAST[31] clear after accepted pushes");
    push_error_enable = ERR_PUSH_MASK;
    host.write_check(REG_IRQ_ERR_EN, push_error_enable);
    expect_push(entry, 32'(1 << ERR_TABLE_FULL), "push into a full table");

    // SOFT RESET EMPTIES THE TABLE
    host.write_check(REG_IRQ_EVT_EN, 32'h1);
    host.write_check(REG_CTX_ADDR, 32'h0000_0205);
    env.soft_reset_to_flush();
    host.push(entry);
    host.read_check(REG_ERROR, 32'(1 << ERR_PUSH_BLOCKED), '1, RESP_OKAY, "push while flushing");
    expect_irq(32'(1 << ERR_PUSH_BLOCKED), "push while flushing");
    host.write_check(REG_ERROR, 32'(1 << ERR_PUSH_BLOCKED));
    expect_irq(0, "push while flushing, after clearing");
    push_error_enable = 0;
    host.write_check(REG_IRQ_ERR_EN, push_error_enable);
    env.restart();
    host.read_check(REG_JOB_PRB, entry.prb, '1, RESP_OKAY, "JOB_PRB kept by the soft reset");
    host.read_check(REG_JOB_CFG, entry.cfg, '1, RESP_OKAY, "JOB_CFG kept by the soft reset");
    host.read_check(REG_IRQ_EVT_EN, 32'h1, '1, RESP_OKAY, "IRQ_EVT_EN kept by the soft reset");
    host.read_check(REG_CTX_ADDR, 32'h0000_0205, '1, RESP_OKAY, "CTX_ADDR kept by the soft reset");
    host.read_check(REG_ERROR, 0, '1, RESP_OKAY, "ERROR after restart");
    host.read_check(REG_EVENT, 0, '1, RESP_OKAY, "EVENT after restart");
    host.read_check(REG_CNT_JOB_DONE, 0, '1, RESP_OKAY, "CNT_JOB_DONE after restart");
  endtask

endclass
