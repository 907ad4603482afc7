class tb_scoreboard;
  llr_beat_t expected[$];
  tb_source re_source;
  longint beats_checked;
  longint res_checked;
  int mismatches;
  int report_limit = 8;

  // OUTPUT STATE
  bit job_open;
  int open_job;
  logic [7:0] open_tag;

  // SOFT RESET
  bit soft_active;
  longint soft_cycle;
  int regular_allowed;
  bit closing_seen;

  // FIGURES
  bit measure_latency;
  longint latency_max;
  real latency_sum;
  longint latency_count;
  longint latency_over;
  longint first_cycle;
  longint last_cycle;
  longint job_last_cycle[int];
  longint re_end_of_tag[int][$];  // cycle of the last beat of each RE, by job tag
  longint first_beat_of_tag[int];
  longint phase_beats;
  longint phase_res;

  // LATENCY BY JOB
  // Keyed by phase and job position, as phase * 65536 + job.
  longint job_latency_min[int];
  longint job_latency_max[int];
  longint job_latency_sum[int];
  longint job_latency_count[int];

  function automatic void expect_phase(tb_case source, int phase);
    source.llr_of_phase(phase, expected);
    phase_beats = 0;
    phase_res = 0;
    first_cycle = -1;
    job_last_cycle.delete();
    re_end_of_tag.delete();
    first_beat_of_tag.delete();
  endfunction

  function automatic string describe(llr_beat_t beat);
    return $sformatf("phase %0d job %0d (tag 0x%02h) RE %0d beat %0d", beat.phase, beat.job, beat.user[7:0],
                     beat.re, beat.beat);
  endfunction

  function automatic void observe(llr_beat_t actual, longint cycle);
    if (first_cycle < 0) first_cycle = cycle;
    last_cycle = cycle;
    beats_checked++;
    phase_beats++;

    // CLOSING BEAT
    if (actual.keep == '0) begin
      if (!soft_active) fail($sformatf("m_llr: beat with tkeep 0 at cycle %0d outside a soft reset", cycle));
      else if (closing_seen) fail($sformatf("m_llr: second closing beat at cycle %0d", cycle));
      else if (!job_open) fail($sformatf("m_llr: closing beat at cycle %0d but no job output is open", cycle));
      else begin
        if (!actual.last || !actual.user[8] || actual.user[7:0] !== open_tag)
          fail($sformatf("m_llr: closing beat of job %0d has tlast %0b tuser 0x%03h, expected tlast 1 tuser 0x%03h",
                         open_job, actual.last, actual.user, {1'b1, open_tag}));
        if (actual.last) job_open = 0;
        note($sformatf("m_llr: closing beat of job %0d at cycle %0d", open_job, cycle));
      end
      closing_seen = 1;
      return;
    end

    // BEATS AFTER SOFT RESET
    if (soft_active && (closing_seen || (cycle > soft_cycle && regular_allowed == 0))) begin
      fail($sformatf("m_llr: beat at cycle %0d after the soft reset was answered at cycle %0d", cycle, soft_cycle));
      return;
    end
    if (soft_active && cycle > soft_cycle) regular_allowed--;

    compare(actual, cycle);
  endfunction

  function automatic void compare(llr_beat_t actual, longint cycle);
    llr_beat_t want;
    logic [255:0] mask;
    string diffs;
    if (expected.size() == 0) begin
      fail($sformatf("m_llr: extra beat at cycle %0d (tuser 0x%03h tlast %0b tkeep 0x%08h)", cycle, actual.user,
                     actual.last, actual.keep));
      return;
    end
    want = expected.pop_front();
    mask = keep_mask(want.keep);
    diffs = "";
    if (actual.keep !== want.keep)
      diffs = {diffs, $sformatf(" tkeep 0x%08h expected 0x%08h;", actual.keep, want.keep)};
    if (actual.last !== want.last) diffs = {diffs, $sformatf(" tlast %0b expected %0b;", actual.last, want.last)};
    if (actual.user !== want.user)
      diffs = {diffs, $sformatf(" tuser 0x%03h expected 0x%03h;", actual.user, want.user)};
    if ((actual.data & mask) !== (want.data & mask)) begin
      int shown = 0;
      int hidden = 0;
      diffs = {diffs, " LLR bytes"};
      for (int b = 0; b < 32; b++)
        if (want.keep[b] && actual.data[8*b+:8] !== want.data[8*b+:8]) begin
          if (shown++ < 6)
            diffs = {diffs, $sformatf(" [%0d] %0d/%0d", b + 32 * want.beat, $signed(actual.data[8*b+:8]),
                                      $signed(want.data[8*b+:8]))};
          else hidden++;
        end
      if (hidden > 0) diffs = {diffs, $sformatf(" and %0d more", hidden)};
      diffs = {diffs, " (observed/expected)"};
    end
    if (diffs != "") begin
      mismatches++;
      if (mismatches <= report_limit)
        fail($sformatf("m_llr: %s at cycle %0d:%s", describe(want), cycle, diffs));
      else error_count++;
    end

    // JOB AND RE TRACKING
    job_open = !actual.last;
    open_job = want.job;
    open_tag = want.user[7:0];
    if (want.last) job_last_cycle[want.job] = cycle;
    if (!first_beat_of_tag.exists(int'(want.user[7:0]))) first_beat_of_tag[int'(want.user[7:0])] = cycle;
    if (want.re_end) begin
      res_checked++;
      re_end_of_tag[int'(want.user[7:0])].push_back(cycle);
      if (measure_latency && re_source != null && !re_source.re_end_cycle.exists(phase_res))
        fail($sformatf("m_llr: %s left before its last s_re beat was taken", describe(want)));
      else if (measure_latency && re_source != null) begin
        longint latency = cycle - re_source.re_end_cycle[phase_res];
        latency_count++;
        latency_sum += real'(latency);
        if (latency > latency_max) latency_max = latency;
        if (latency > TARGET_LATENCY) latency_over++;
        job_latency(want.phase * 65536 + want.job, latency);
      end
      phase_res++;
    end
  endfunction

  function automatic void job_latency(int key, longint latency);
    if (!job_latency_count.exists(key)) begin
      job_latency_min[key] = latency;
      job_latency_max[key] = latency;
      job_latency_sum[key] = 0;
      job_latency_count[key] = 0;
    end
    if (latency < job_latency_min[key]) job_latency_min[key] = latency;
    if (latency > job_latency_max[key]) job_latency_max[key] = latency;
    job_latency_sum[key] += latency;
    job_latency_count[key]++;
  endfunction

  // SOFT RESET RULES
  function automatic void soft_reset_armed();
    soft_active = 1;
    soft_cycle = 64'h7fff_ffff_ffff_ffff;
    closing_seen = 0;
    regular_allowed = 0;
  endfunction

  function automatic void soft_reset_answered(longint cycle, bit held);
    soft_cycle = cycle;
    regular_allowed = held ? 1 : 0;
  endfunction

  function automatic void soft_reset_done();
    if (job_open) fail($sformatf("m_llr: output of job %0d was left open by the soft reset", open_job));
    flush("soft reset");
  endfunction

  function automatic void flush(string reason);
    foreach (expected[i])
      if (expected[i].certain) begin
        fail($sformatf("m_llr: %s never arrived before the %s", describe(expected[i]), reason));
        break;
      end
    if (expected.size() > 0)
      note($sformatf("scoreboard: %0d expected beats dropped by the %s, from %s", expected.size(), reason,
                     describe(expected[0])));
    expected.delete();
    job_open = 0;
    soft_active = 0;
    closing_seen = 0;
  endfunction

  function automatic void final_check();
    if (expected.size() > 0)
      fail($sformatf("m_llr: %0d expected beats never arrived, the first is %s", expected.size(),
                     describe(expected[0])));
    note($sformatf("scoreboard: %0d beats, %0d REs compared, %0d mismatching beats", beats_checked, res_checked,
                   mismatches));
  endfunction
endclass

class tb_sink;
  virtual tb_axis_if vif;
  virtual tb_sys_if sys;
  tb_scoreboard scoreboard;
  int ready_percent = 100;
  int hold_permille = 0;  // chance per cycle of starting a long hold
  int hold_min = 20;
  int hold_max = 400;
  bit hold_forced;
  int hold_left;
  longint stall_cycles;  // m_llr beat presented and not taken

  function new(virtual tb_axis_if vif, virtual tb_sys_if sys, tb_scoreboard scoreboard);
    this.vif = vif;
    this.sys = sys;
    this.scoreboard = scoreboard;
  endfunction

  function automatic void backpressure(int ready_percent, int hold_permille = 0, int hold_min = 20,
                                       int hold_max = 400);
    this.ready_percent = ready_percent;
    this.hold_permille = hold_permille;
    this.hold_min = hold_min;
    this.hold_max = hold_max;
  endfunction

  task automatic run();
    vif.tready <= 0;
    forever begin
      bit ready;
      @(posedge vif.clk);
      if (sys.rst_n && vif.tvalid && !vif.tready) stall_cycles++;
      if (sys.rst_n && vif.tvalid && vif.tready) begin
        llr_beat_t beat;
        beat.job = -1;
        beat.re = -1;
        beat.beat = -1;
        beat.re_end = 0;
        beat.data = vif.tdata;
        beat.keep = vif.tkeep;
        beat.last = vif.tlast;
        beat.user = vif.tuser;
        scoreboard.observe(beat, sys.cycle);
      end

      // NEXT READY
      if (hold_forced) ready = 0;
      else if (hold_left > 0) begin
        hold_left--;
        ready = 0;
      end else if (hold_permille > 0 && $urandom_range(999) < hold_permille) begin
        hold_left = $urandom_range(hold_min, hold_max);
        ready = 0;
      end else ready = ($urandom_range(99) < ready_percent);
      vif.tready <= ready;
    end
  endtask
endclass
