class tb_gap_cfg;
  rand int unsigned gap_percent;  // chance of idle cycles before a beat
  rand int unsigned gap_max;
  int unsigned gap_limit = 30;

  constraint gap_c {
    gap_percent inside {[0 : gap_limit]};
    gap_max inside {[1 : 6]};
  }
endclass

class tb_source;
  string name;
  virtual tb_axis_if vif;
  virtual tb_sys_if sys;
  stream_beat_t queue[$];
  tb_gap_cfg gaps;
  bit use_gaps;  // random gaps on top of the case's own
  bit holding;  // a beat is presented and not yet taken
  bit stalled;  // present nothing new
  stream_beat_t current;
  int gap_left = -1;
  longint beats_taken;
  int random_gap_cycles;  // idle cycles drawn on top of the case's own
  longint re_taken;
  longint re_end_cycle[longint];  // RE number in the phase to the cycle its last beat was taken
  longint re_offer_cycle[longint];  // RE number in the phase to the first cycle its first beat was presented
  longint re_first_cycle[longint];  // RE number in the phase to the cycle its first beat was taken
  longint re_offered;
  bit in_re;  // the last beat presented did not end its RE
  longint tlast_cycles[$];
  longint first_cycle = -1;
  longint phase_first_beat;  // beats_taken when the phase started

  function new(string name, virtual tb_axis_if vif, virtual tb_sys_if sys);
    this.name = name;
    this.vif = vif;
    this.sys = sys;
    gaps = new();
    gaps.gap_percent = 0;
    gaps.gap_max = 1;
  endfunction

  function automatic void add(ref stream_beat_t beats[$]);
    foreach (beats[i]) queue.push_back(beats[i]);
  endfunction

  function automatic void new_phase();
    phase_first_beat = beats_taken;
    re_taken = 0;
    re_end_cycle.delete();
    re_offer_cycle.delete();
    re_first_cycle.delete();
    re_offered = 0;
    in_re = 0;
    tlast_cycles.delete();
    first_cycle = -1;
  endfunction

  // One draw per phase keeps randomize() off the beat path.
  function automatic void new_gaps(int unsigned limit);
    gaps.gap_limit = limit;
    if (!gaps.randomize()) fail($sformatf("%s: gap randomization failed", name));
  endfunction

  function automatic bit idle();
    return !holding && queue.size() == 0;
  endfunction

  // Soft reset: queued beats are dropped, a presented beat stays until it is taken.
  function automatic void stop();
    queue.delete();
    gap_left = -1;
  endfunction

  task automatic abort();
    queue.delete();
    holding = 0;
    gap_left = -1;
    vif.tvalid <= 0;
  endtask

  // A beat presented at a rising edge is seen valid from the next cycle on.
  task automatic present();
    current = queue.pop_front();
    if (!in_re) re_offer_cycle[re_offered++] = sys.cycle + 1;
    in_re = !current.re_end;
    holding = 1;
    gap_left = -1;
    vif.tvalid <= 1;
    vif.tdata <= current.data;
    vif.tlast <= current.last;
  endtask

  // Presents the next beat in this cycle, without its gap. A beat presented during a reset is held
  // through it, as by a source that the block's reset does not reach.
  task automatic present_now(bit in_reset = 0);
    if (holding || queue.size() == 0 || (!sys.rst_n && !in_reset) || stalled) return;
    present();
  endtask

  task automatic run();
    vif.tvalid <= 0;
    vif.tlast <= 0;
    vif.tdata <= '0;
    vif.tkeep <= '0;
    vif.tuser <= '0;
    forever begin
      @(posedge vif.clk);

      // HANDSHAKE
      if (holding && vif.tvalid && vif.tready) begin
        holding = 0;
        beats_taken++;
        if (first_cycle < 0) first_cycle = sys.cycle;
        if (!re_first_cycle.exists(re_taken)) re_first_cycle[re_taken] = sys.cycle;
        if (current.re_end) re_end_cycle[re_taken++] = sys.cycle;
        if (current.last) tlast_cycles.push_back(sys.cycle);
      end

      // NEXT BEAT
      if (holding) continue;
      if (queue.size() == 0 || stalled || !sys.rst_n) begin
        vif.tvalid <= 0;
        continue;
      end
      if (gap_left < 0) begin
        gap_left = queue[0].gap;
        if (use_gaps && $urandom_range(99) < gaps.gap_percent) begin
          int extra = $urandom_range(1, gaps.gap_max);
          gap_left += extra;
          random_gap_cycles += extra;
        end
      end
      if (gap_left > 0) begin
        gap_left--;
        vif.tvalid <= 0;
      end else present();
    end
  endtask
endclass
