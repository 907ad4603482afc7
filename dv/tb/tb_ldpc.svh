typedef struct {
  int         phase;
  logic [7:0] tag;
  int         wait_tag;  // store job whose last m_llr beat must be taken first, or -1
  int         hold_beats;  // s_re beats of the phase that come before the named later job, or -1
  int         beats;
  int         res;
} decode_job_t;

typedef struct {
  int           phase;
  bit           last;
  logic [31:0]  keep;
  logic [255:0] data;
} apr_beat_t;

class tb_ldpc;
  virtual tb_axis_if vif;
  virtual tb_axis_if llr_vif;
  virtual tb_sys_if sys;
  tb_source re;
  decode_job_t jobs[$];
  apr_beat_t beats[$];
  int delay;  // decoding time in cycles after the store job's output
  int gap_percent;
  bit use_gaps;

  // DRIVER
  apr_beat_t queue[$];
  apr_beat_t current;
  bit holding;
  bit stalled;  // present nothing new
  int gap_left = -1;
  int pending;  // rescore jobs of the phase whose beats are not queued yet
  bit decoding;  // a job's store output has left and its decoding time runs
  int generation;  // a reset cancels every release in flight
  longint beats_taken;
  longint phase_base;  // beats taken before the phase
  longint re_base;

  // OUTPUT SEEN ON M_LLR
  bit done_tags[int];
  longint first_out[int];
  longint last_out[int];

  function new(virtual tb_axis_if vif, virtual tb_axis_if llr_vif, virtual tb_sys_if sys, tb_source re);
    this.vif = vif;
    this.llr_vif = llr_vif;
    this.sys = sys;
    this.re = re;
  endfunction

  // CASE FILES
  function automatic bit load(string dir);
    int fd;
    string line;
    string key;
    jobs.delete();
    beats.delete();
    fd = $fopen({dir, "/decoder.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("case file %s/decoder.txt cannot be opened", dir));
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      decode_job_t job;
      int value;
      int tag;
      if (tb_case::skip_line(line)) continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "delay": if ($sscanf(line, "%s %d", key, value) == 2) delay = value;
        "gap_percent": if ($sscanf(line, "%s %d", key, value) == 2) gap_percent = value;
        "job": begin
          if ($sscanf(line, "%s %d %d %d %d %d %d", key, job.phase, tag, job.wait_tag, job.hold_beats, job.beats,
                      job.res) != 7) begin
            fail($sformatf("decoder.txt: bad line '%s'", line));
            continue;
          end
          job.tag = 8'(tag);
          jobs.push_back(job);
        end
        default: fail($sformatf("decoder.txt: bad line '%s'", line));
      endcase
    end
    $fclose(fd);

    fd = $fopen({dir, "/s_apr.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("case file %s/s_apr.txt cannot be opened", dir));
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      apr_beat_t beat;
      int gap;
      int last;
      if (tb_case::skip_line(line)) continue;
      if ($sscanf(line, "%d %d %d %h %h", beat.phase, gap, last, beat.keep, beat.data) != 5) begin
        fail($sformatf("s_apr.txt: bad line '%s'", line));
        continue;
      end
      beat.last = (last != 0);
      beats.push_back(beat);
    end
    $fclose(fd);
    note($sformatf("decoder: %0d rescore jobs, %0d s_apr beats, delay %0d cycles", jobs.size(), beats.size(), delay));
    return 1;
  endfunction

  function automatic bit idle();
    return !holding && queue.size() == 0 && pending == 0;
  endfunction

  // RESETS
  // Soft reset: queued and unreleased beats are dropped, a presented beat stays until it is taken.
  function automatic void stop();
    generation++;
    queue.delete();
    pending = 0;
    decoding = 0;
    gap_left = -1;
  endfunction

  task automatic abort();
    stop();
    holding = 0;
    vif.tvalid <= 0;
  endtask

  // PHASE
  task automatic start_phase(int phase, bit gaps);
    decode_job_t phase_jobs[$];
    apr_beat_t phase_beats[$];
    int count = 0;
    use_gaps = gaps;
    phase_base = beats_taken;
    re_base = re.beats_taken;
    done_tags.delete();
    first_out.delete();
    last_out.delete();
    foreach (jobs[i])
      if (jobs[i].phase == phase) begin
        phase_jobs.push_back(jobs[i]);
        count += jobs[i].beats;
      end
    foreach (beats[i]) if (beats[i].phase == phase) phase_beats.push_back(beats[i]);
    if (count != phase_beats.size())
      fail($sformatf("decoder: phase %0d lists %0d s_apr beats for its jobs and has %0d", phase, count,
                     phase_beats.size()));
    pending = phase_jobs.size();
    if (pending > 0)
      fork
        deliver(phase_jobs, phase_beats, generation);
      join_none
  endtask

  // One job at a time, in job order, as a single decoder returns its a priori LLRs.
  task automatic deliver(decode_job_t phase_jobs[$], apr_beat_t phase_beats[$], int owner);
    int next = 0;
    foreach (phase_jobs[i]) begin
      decode_job_t job = phase_jobs[i];

      // STORE OUTPUT TAKEN
      while (job.wait_tag >= 0 && !done_tags.exists(job.wait_tag)) begin
        @(posedge sys.clk);
        if (generation != owner) return;
      end

      // HOLD FOR A LATER JOB
      while (job.hold_beats >= 0 && re.beats_taken - re_base <= longint'(job.hold_beats)) begin
        @(posedge sys.clk);
        if (generation != owner) return;
      end
      if (job.hold_beats >= 0)
        note($sformatf("decoder: job 0x%02h released at cycle %0d, after s_re took %0d beats of the phase", job.tag,
                       sys.cycle, re.beats_taken - re_base));

      // DECODING TIME
      decoding = 1;
      repeat (delay) begin
        @(posedge sys.clk);
        if (generation != owner) begin
          decoding = 0;
          return;
        end
      end
      decoding = 0;
      for (int b = 0; b < job.beats; b++) queue.push_back(phase_beats[next++]);
      pending--;
    end
  endtask

  // DRIVER AND MONITOR
  task automatic present();
    current = queue.pop_front();
    holding = 1;
    gap_left = -1;
    vif.tvalid <= 1;
    vif.tdata <= current.data;
    vif.tkeep <= current.keep;
    vif.tlast <= current.last;
  endtask

  task automatic run();
    vif.tvalid <= 0;
    vif.tlast <= 0;
    vif.tdata <= '0;
    vif.tkeep <= '0;
    vif.tuser <= '0;
    forever begin
      @(posedge vif.clk);

      // M_LLR
      if (sys.rst_n && llr_vif.tvalid && llr_vif.tready && llr_vif.tkeep != '0) begin
        int tag = int'(llr_vif.tuser[7:0]);
        if (!first_out.exists(tag)) first_out[tag] = sys.cycle;
        last_out[tag] = sys.cycle;
        if (llr_vif.tlast) done_tags[tag] = 1;
      end

      // HANDSHAKE
      if (holding && vif.tvalid && vif.tready) begin
        holding = 0;
        beats_taken++;
      end

      // NEXT BEAT
      if (holding) continue;
      if (queue.size() == 0 || stalled || !sys.rst_n) begin
        vif.tvalid <= 0;
        continue;
      end
      if (gap_left < 0) gap_left = (use_gaps && $urandom_range(99) < gap_percent) ? $urandom_range(1, 6) : 0;
      if (gap_left > 0) begin
        gap_left--;
        vif.tvalid <= 0;
      end else present();
    end
  endtask

  // FIGURES
  // Cycles per RE of each rescore job, from its first to its last m_llr beat.
  function automatic void report_rate(int phase);
    int measured = 0;
    foreach (jobs[i]) begin
      real cycles_per_re;
      int tag = int'(jobs[i].tag);
      if (jobs[i].phase != phase) continue;
      if (!first_out.exists(tag) || jobs[i].res < 2) begin
        fail($sformatf("rescore job 0x%02h left no output to measure", tag));
        continue;
      end
      cycles_per_re = real'(last_out[tag] - first_out[tag]) / real'(jobs[i].res - 1);
      $display("FIGURE rescore_cycles_per_re %.3f", cycles_per_re);
      $display("FIGURE rescore_res %0d", jobs[i].res);
      measured++;
      if (cycles_per_re > CLOCK_MHZ / TARGET_MRES)
        fail($sformatf("rescore job 0x%02h took %.3f cycles per RE, the target is one RE every 4 cycles", tag,
                       cycles_per_re));
    end
    if (measured == 0) fail("no rescore job was measured");
  endfunction
endclass
