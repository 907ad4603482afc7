module tb_lll;
  import tgl_pkg::*;

  localparam int MAX_CONTEXTS = 512;
  localparam int IN_BEATS = PREP_BEATS_QR;
  localparam int OUT_BEATS = PREP_BEATS_LLL;
  localparam int IN_BEAT_W = 520;
  localparam int OUT_BEAT_W = 532;
  localparam int HDR_W = $bits(mat_hdr_t);
  localparam int ROW_W = MAX_LAYERS * 2 * DATA_W;
  localparam int MATRIX_INTERVAL = 336;
  localparam int SLOW_CONTEXTS = 24;  // longest-running contexts that open the interval and back-to-back phases
  localparam int WATCHDOG_CYCLES = 5000;
  localparam longint TIMEOUT_CYCLES = 400_000;

  // PREPARATION BUDGET
  localparam int PREP_LIMIT = 1024;  // last s_ch beat to READY
  // The QR array takes the first row on its 15-cycle row grid, up to 14 cycles after ingress offers
  // it. The inserted bounds beat holds the reduction output for a cycle.
  localparam int PREP_BEFORE = 442;  // last s_ch beat to last QR beat: ingress 12, grid 14, QR 416
  localparam int PREP_AFTER = 4;  // last reduced beat to READY: bounds beat 1, bounds register 1, write 2
  localparam int LLL_BUDGET = PREP_LIMIT - PREP_BEFORE - PREP_AFTER;

  // LOOP PASSES
  // The model's loop, one word a pass, and for each context where its passes start.
  typedef struct packed {
    logic [4:0]  spare_flags;
    logic        dropped;    // a group of a clean-up or of the final size reduction not made
    logic        tinv_over;  // an update or group not made because T^-1 would leave its range
    logic        singular;   // the input R singular by the model's test
    logic [7:0]  skipped;   // final groups above group 0 that overflow
    logic [7:0]  directed;  // must meet both conditions whatever the plusargs
    logic [31:0] first_pass;
    logic [15:0] passes;
    logic [15:0] levels;
  } timing_t;

  typedef enum logic [3:0] {
    PASS_KEEP,
    PASS_SWAP,
    PASS_CAP,
    PASS_DEGENERATE,
    PASS_SIZE_CLEANUP,
    PASS_SWAP_CLEANUP,
    PASS_SIZE_OVERFLOW,
    PASS_SWAP_OVERFLOW
  } pass_e;

  typedef struct packed {
    logic [4:0] spare;
    logic       cleanup_drop;  // the clean-up of this pass drops a group and ends the loop
    logic       d_saturated;   // the swap saturates d
    logic       scaled;        // the swap has rho2 below 2^10
    pass_e      outcome;
    logic [3:0] k;
  } pass_t;

  // Events of one context as the testbench walks its passes
  typedef struct {
    int loop;  // cycles from the first pass to the hand-over, clean-ups included
    int passes;
    int first_swaps;
    int later_swaps;
    int waits;
    int saturated;
    int saturated_drops;  // swaps beyond the words whose clean-up ends the loop
    int cleanups;
    int cleanup_drops;
    int scaled;
    int d_saturated;
    int cleanup_slot_waits[4];
    int first_cleanup_wait;  // -1 without a clean-up
  } events_t;

  localparam int TIMING_W = $bits(timing_t);
  localparam int MAX_TRACE = 1 << 16;
  localparam int SLOT_WAITS = 4;
  // An engine unloads no sooner than the second cycle after the last beat of its context.
  localparam int UNLOAD_FLOOR = 2 + OUT_BEATS;

  // PHASES
  localparam int PHASES = 6;
  localparam int PHASE_RANDOM = 0;
  localparam int PHASE_INTERVAL = 1;
  localparam int PHASE_BACK_TO_BACK = 2;
  localparam int PHASE_HARD_RESET = 3;
  localparam int PHASE_DATAPATH_RESET = 4;
  localparam int PHASE_EVENTS = 5;  // contexts sent at planned slot waits
  localparam int RESET_CONTEXT = 2;  // context of a reset phase cut by its reset
  localparam int RESET_BEAT = 20;

  // VECTORS
  logic [31:0] plan_mem[PHASES];
  logic [127:0] hdr_mem[MAX_CONTEXTS];
  logic [127:0] hdr_out_mem[MAX_CONTEXTS];  // with the error mark of a dropped final group
  logic [IN_BEAT_W-1:0] in_mem[MAX_CONTEXTS*IN_BEATS];
  logic [OUT_BEAT_W-1:0] out_mem[MAX_CONTEXTS*OUT_BEATS];
  logic [ROW_W-1:0] channel_mem[MAX_CONTEXTS*MAX_PORTS];
  logic [MAX_LEVELS*MAX_LEVELS*32-1:0] extension_mem[MAX_CONTEXTS];
  logic [TIMING_W-1:0] timing_mem[MAX_CONTEXTS];
  logic [15:0] pass_mem[MAX_TRACE];
  int phase_first[PHASES];
  int phase_count[PHASES];
  int contexts;
  string vector_dir;
  int max_messages;
  int dump_context;  // context whose output beats are printed, for debugging
  int trace_words;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/tests/unit_lll";
    if (!$value$plusargs("max_messages=%d", max_messages)) max_messages = 30;
    if (!$value$plusargs("dump_context=%d", dump_context)) dump_context = -1;
    $readmemh({vector_dir, "/plan.hex"}, plan_mem);
    contexts = 0;
    for (int p = 0; p < PHASES; p++) begin
      phase_first[p] = contexts;
      phase_count[p] = int'(plan_mem[p]);
      contexts += phase_count[p];
    end
    if (contexts < 1 || contexts > MAX_CONTEXTS)
      $fatal(1, "tb_lll: %0d contexts in %s", contexts, vector_dir);
    if (phase_count[PHASE_INTERVAL] < SLOW_CONTEXTS || phase_count[PHASE_BACK_TO_BACK] < SLOW_CONTEXTS
        || phase_count[PHASE_HARD_RESET] <= RESET_CONTEXT + 1 || phase_count[PHASE_DATAPATH_RESET] <= RESET_CONTEXT + 1
        || phase_count[PHASE_EVENTS] < 2 * SLOT_WAITS)
      $fatal(1, "tb_lll: phases too short in %s", vector_dir);
    $readmemh({vector_dir, "/hdr.hex"}, hdr_mem, 0, contexts - 1);
    $readmemh({vector_dir, "/hdr_out.hex"}, hdr_out_mem, 0, contexts - 1);
    $readmemh({vector_dir, "/in.hex"}, in_mem, 0, contexts * IN_BEATS - 1);
    $readmemh({vector_dir, "/out.hex"}, out_mem, 0, contexts * OUT_BEATS - 1);
    $readmemh({vector_dir, "/channel.hex"}, channel_mem, 0, contexts * MAX_PORTS - 1);
    $readmemh({vector_dir, "/extension.hex"}, extension_mem, 0, contexts - 1);
    $readmemh({vector_dir, "/timing.hex"}, timing_mem, 0, contexts - 1);
    trace_words = 0;
    for (int c = 0; c < contexts; c++) begin
      timing_t timing;
      timing = timing_t'(timing_mem[c]);
      if ($isunknown(timing_mem[c]) || timing.levels < 2 || timing.levels > MAX_LEVELS || timing.passes < 1
          || int'(timing.first_pass) != trace_words)
        $fatal(1, "tb_lll: no loop passes for context %0d in %s", c, vector_dir);
      trace_words += int'(timing.passes);
    end
    if (trace_words > MAX_TRACE) $fatal(1, "tb_lll: %0d loop passes in %s", trace_words, vector_dir);
    $readmemh({vector_dir, "/passes.hex"}, pass_mem, 0, trace_words - 1);
    for (int w = 0; w < trace_words; w++) begin
      pass_t word;
      word = pass_t'(pass_mem[w]);
      if ($isunknown(pass_mem[w]) || word.outcome > PASS_SWAP_OVERFLOW || word.k < 1)
        $fatal(1, "tb_lll: loop pass %0d unreadable in %s", w, vector_dir);
    end
  end

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle;

  always #1.356 clk = !clk;

  // DUT
  tgl_ctl_if ctl ();
  tgl_prep_if prep_in ();
  tgl_prep_if prep_out ();
  tgl_mat_if mat ();

  tgl_lll u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .prep_in (prep_in),
      .prep_out(prep_out)
  );

  assign ctl.flush      = 1'b0;
  assign ctl.drain_req  = 1'b0;
  assign ctl.drain_done = 1'b0;

  // INVARIANTS
  // The sorted channel, as the QR array would see it, and the model's product of the sigma I rows reach
  // the monitor on ports of their own.
  int monitor_checked;
  int monitor_failed;
  logic extension_valid;
  logic [MAX_LEVELS*MAX_LEVELS*32-1:0] extension;

  tb_prep_monitor #(
      .BOUNDS_BEAT(1'b0)
  ) u_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_reset       (ctl.dp_reset),
      .mat            (mat),
      .prep_in        (prep_in),
      .prep_out       (prep_out),
      .extension_valid(extension_valid),
      .extension      (extension),
      .checked        (monitor_checked),
      .failed         (monitor_failed)
  );

  assign mat.ready = 1'b1;

  // BOOKKEEPING
  int expected[$];  // contexts whose output is due, in order
  longint in_last_cycle[MAX_CONTEXTS];
  longint out_last_cycle[MAX_CONTEXTS];
  lll_status_t out_status[MAX_CONTEXTS];
  logic checked_ok[MAX_CONTEXTS];
  int out_beat;
  int checked;
  int lost;
  int mismatches;
  int failures;
  int messages;
  longint last_progress;
  logic in_reset;
  longint release_cycle;  // first cycle out of the last reset
  logic engine_turn;  // engine of the next context
  logic in_engine[MAX_CONTEXTS];
  logic held[MAX_CONTEXTS];  // left behind the context ahead of it
  longint in_release[MAX_CONTEXTS];
  longint previous_out_last;
  int timed;
  int timed_mismatches;
  int slot_waits_seen[SLOT_WAITS];
  int planned_wait[MAX_CONTEXTS];  // slot wait that the send of an event context aims at, or -1
  int floor_seen;
  logic sending;
  int ready_percent;
  int hold_cycles;
  int cleanup_plans;  // event contexts with a clean-up planned so far
  events_t timed_events[MAX_CONTEXTS];
  int r_beats[MAX_LEVELS][MAX_LEVELS];  // R of the context leaving, from its RCOL beats
  int directed_checked;
  int directed_broken;
  int tinv_over_seen;

  function automatic void fail(input string text);
    failures++;
    messages++;
    if (messages <= max_messages) $error("tb_lll: %s", text);
  endfunction

  // STIMULUS
  // The testbench drives at the falling edge and counts handshakes at the rising edge, so the result
  // does not depend on the order in which the simulator runs processes at one edge.
  int in_context;  // context and beat on prep_in
  int in_beat;
  int in_taken;

  task automatic send_matrix(input int c);
    for (int k = 0; k < MAX_PORTS; k++) begin
      mat.valid = 1'b1;
      mat.row_index = 4'(k);
      mat.last = k == MAX_PORTS - 1;
      mat.hdr = mat_hdr_t'(hdr_mem[c][HDR_W-1:0]);
      mat.row = channel_mem[c*MAX_PORTS+k];
      extension_valid = k == 0;
      extension = extension_mem[c];
      @(negedge clk);
    end
    mat.valid = 1'b0;
    extension_valid = 1'b0;
  endtask

  // Returns early when the context's planned reset cuts it. The matrix runs beside the first QR beats,
  // so it does not slow back-to-back traffic, and it is complete before a planned reset.
  task automatic send_context(input int c, input int gap_percent, input int cut_beat,
                              input logic datapath);
    fork
      send_matrix(c);
    join_none
    for (int b = 0; b < IN_BEATS; b++) begin
      logic [IN_BEAT_W-1:0] word;
      int taken;
      if (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
        prep_in.valid = 1'b0;
        repeat ($urandom_range(1, 6)) @(negedge clk);
      end
      word = in_mem[c*IN_BEATS+b];
      in_context = c;
      in_beat = b;
      prep_in.valid = 1'b1;
      prep_in.last = b == IN_BEATS - 1;
      prep_in.kind = prep_kind_e'(word[518:516]);
      prep_in.index = word[515:512];
      prep_in.hdr = mat_hdr_t'(hdr_mem[c][HDR_W-1:0]);
      prep_in.status = '0;
      prep_in.data = word[511:0];
      taken = in_taken;
      do @(negedge clk); while (in_taken == taken);
      if (b == cut_beat) begin
        prep_in.valid = 1'b0;
        apply_reset(datapath);
        return;
      end
    end
    prep_in.valid = 1'b0;
    prep_in.data  = 'x;
  endtask

  // Every context in flight is lost, and the next one starts clean.
  task automatic apply_reset(input logic datapath);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    if (datapath) ctl.dp_reset = 1'b1;
    else rst_n = 1'b0;
    repeat (datapath ? SOFT_RESET_CYCLES : 8) @(negedge clk);
    ctl.dp_reset = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic run_phase(input int phase);
    int first;
    longint start;

    first = phase_first[phase];
    for (int n = 0; n < phase_count[phase]; n++) begin
      int c;
      c = first + n;
      case (phase)
        PHASE_RANDOM: begin
          repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 40) : 0) @(negedge clk);
          send_context(c, 15, -1, 1'b0);
        end
        PHASE_INTERVAL: begin
          if (n == 0) start = cycle;
          while (cycle < start + longint'(n) * MATRIX_INTERVAL) @(negedge clk);
          send_context(c, 0, -1, 1'b0);
        end
        PHASE_BACK_TO_BACK: send_context(c, 0, -1, 1'b0);
        PHASE_EVENTS: begin
          if (n == 0) start = cycle;
          while (cycle < start + longint'(n) * MATRIX_INTERVAL) @(negedge clk);
          if (walk(c, cycle, engine_turn, release_cycle, 1'b0).cleanups > 0) begin
            planned_wait[c] = cleanup_plans % SLOT_WAITS;
            cleanup_plans++;
          end else begin
            planned_wait[c] = (n / 2) % SLOT_WAITS;
          end
          repeat (send_delay(c, planned_wait[c])) @(negedge clk);
          send_context(c, 0, -1, 1'b0);
        end
        default: begin
          send_context(c, 10, (n == RESET_CONTEXT) ? RESET_BEAT : -1,
                       phase == PHASE_DATAPATH_RESET);
        end
      endcase
    end
  endtask

  initial begin
    rst_n = 1'b0;
    ctl.dp_reset = 1'b0;
    prep_in.valid = 1'b0;
    prep_in.last = 1'b0;
    mat.valid = 1'b0;
    extension_valid = 1'b0;
    ready_percent = 100;
    hold_cycles = 0;
    out_beat = 0;
    checked = 0;
    lost = 0;
    mismatches = 0;
    failures = 0;
    messages = 0;
    in_taken = 0;
    in_context = 0;
    in_beat = 0;
    sending = 1'b1;
    timed = 0;
    timed_mismatches = 0;
    slot_waits_seen = '{0, 0, 0, 0};
    floor_seen = 0;
    cleanup_plans = 0;
    directed_checked = 0;
    directed_broken = 0;
    tinv_over_seen = 0;
    previous_out_last = -1000;
    engine_turn = 1'b0;
    release_cycle = 0;
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      checked_ok[c] = 1'b0;
      in_engine[c] = 1'b0;
      held[c] = 1'b0;
      planned_wait[c] = -1;
      in_release[c] = 0;
      out_status[c] = '0;
      in_last_cycle[c] = 0;
      out_last_cycle[c] = 0;
    end
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    ready_percent = 60;
    run_phase(PHASE_RANDOM);
    wait_idle();
    ready_percent = 100;
    run_phase(PHASE_INTERVAL);
    wait_idle();
    run_phase(PHASE_BACK_TO_BACK);
    wait_idle();
    ready_percent = 70;
    run_phase(PHASE_HARD_RESET);
    wait_idle();
    run_phase(PHASE_DATAPATH_RESET);
    wait_idle();
    ready_percent = 100;
    run_phase(PHASE_EVENTS);
    wait_idle();
    sending = 1'b0;
    repeat (20) @(negedge clk);
    finish_test();
  end

  task automatic wait_idle();
    while (expected.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // BACKPRESSURE
  // Random phases also hold ready low for up to 200 cycles now and then.
  always @(negedge clk) begin
    if (ready_percent >= 100) begin
      prep_out.ready = 1'b1;
    end else if (hold_cycles > 0) begin
      hold_cycles--;
      prep_out.ready = 1'b0;
    end else if ($urandom_range(999) == 0) begin
      hold_cycles = $urandom_range(20, 200);
      prep_out.ready = 1'b0;
    end else begin
      prep_out.ready = $urandom_range(99) < ready_percent;
    end
  end

  // HANDSHAKES
  // A beat in the cycle where a reset is first seen is dropped by the reset, and nothing may be
  // valid after that cycle until the reset is released.
  initial cycle = 0;
  initial in_reset = 1'b1;

  always @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      if (in_reset && prep_out.valid) fail("prep_out valid during reset");
      if (!in_reset) begin
        lost += expected.size();
        expected.delete();
        out_beat = 0;
      end
      in_reset = 1'b1;
      engine_turn = 1'b0;
    end else begin
      if (in_reset) release_cycle = cycle;
      in_reset = 1'b0;
      if (prep_out.valid && prep_out.ready) begin
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail($sformatf("output beat %0d without a context", out_beat));
        end else begin
          check_beat(expected[0], out_beat);
          out_beat++;
          if (out_beat == OUT_BEATS) begin
            if (timing_of(expected[0]).directed != 0) check_conditions(expected[0]);
            if (timing_of(expected[0]).tinv_over && checked_ok[expected[0]]) tinv_over_seen++;
            out_last_cycle[expected[0]] = cycle;
            if (paced(expected[0])) check_latency(expected[0]);
            previous_out_last = cycle;
            checked++;
            void'(expected.pop_front());
            out_beat = 0;
          end
        end
      end
      if (prep_in.valid && prep_in.ready) begin
        last_progress = cycle;
        if (in_beat == 0) expected.push_back(in_context);
        if (in_beat == IN_BEATS - 1) begin
          in_last_cycle[in_context] = cycle;
          in_engine[in_context] = engine_turn;
          in_release[in_context] = release_cycle;
          engine_turn = !engine_turn;
        end
        in_taken++;
      end
    end
    cycle++;
  end

  task automatic check_beat(input int c, input int b);
    logic [OUT_BEAT_W-1:0] word;
    logic bad;

    word = out_mem[c*OUT_BEATS+b];
    if (c == dump_context) begin
      $display("tb_lll: context %0d beat %0d status %h data %h", c, b, prep_out.status,
               prep_out.data);
    end
    if (b == 0) begin
      out_status[c] = prep_out.status;
      checked_ok[c] = 1'b1;
    end
    if (prep_out.kind == PREP_RCOL) begin
      for (int i = 0; i < MAX_LEVELS; i++) r_beats[i][prep_out.index] = int'($signed(prep_out.data[16*i+:16]));
    end
    bad = prep_out.kind !== prep_kind_e'(word[518:516]) || prep_out.index !== word[515:512]
        || prep_out.status !== word[530:520] || prep_out.last !== (b == OUT_BEATS - 1)
        || prep_out.hdr !== mat_hdr_t'(hdr_out_mem[c][HDR_W-1:0]);
    if (bad) begin
      fail($sformatf(
           "context %0d beat %0d: kind %0d index %0d status %h last %b, expected %0d %0d %h %b%s",
           c,
           b,
           prep_out.kind,
           prep_out.index,
           prep_out.status,
           prep_out.last,
           word[518:516],
           word[515:512],
           word[530:520],
           b == OUT_BEATS - 1,
           (prep_out.hdr !== mat_hdr_t'(hdr_out_mem[c][HDR_W-1:0])) ? ", header differs" : ""
           ));
    end
    if (prep_out.data !== word[511:0]) begin
      bad = 1'b1;
      for (int w = 0; w < PREP_W / 8; w++) begin
        if (prep_out.data[8*w+:8] !== word[8*w+:8]) begin
          fail($sformatf(
               "context %0d beat %0d (kind %0d index %0d): first differing byte %0d is %h, expected %h",
               c,
               b,
               word[518:516],
               word[515:512],
               w,
               prep_out.data[8*w+:8],
               word[8*w+:8]
               ));
          break;
        end
      end
    end
    if (bad) begin
      if (checked_ok[c]) mismatches++;
      checked_ok[c] = 1'b0;
    end
  endtask

  // LATENCY FORMULA
  // Passes resolve 2 cycles apart. A swap at k >= 2 adds 14 and one at k = 1 adds 18 (the reciprocal of
  // row 0), a reciprocal wait 2, and a swap that would leave the loop's words waits 10 for its rotated
  // rows. A clean-up adds its slot wait, 4 cycles a group and 10 more, less 4 when it ends the loop. The
  // final size reduction waits 0 to 3 for its slot and takes 4 cycles a group, and the 50-beat unload
  // and the output register take 45 more. The unload also waits for the last beat, so a one-layer
  // context that takes its first slot leaves at the floor of 52 instead of 51.
  localparam int COST_PASS = 2;
  localparam int COST_SWAP = 14;
  localparam int COST_FIRST_SWAP = 18;
  localparam int COST_WAIT = 2;
  localparam int COST_SATURATED = 10;
  localparam int COST_GROUP = 4;
  localparam int CLEANUP_FIXED = 10;
  localparam int CLEANUP_END_SAVED = 4;  // refill that a clean-up ending the loop saves
  // A clean-up and the final size reduction can both issue their first group 8 cycles before the loop
  // cycles counted up to them are over, measured from the last beat.
  localparam int SLOT_OFFSET = -8;
  localparam int FIXED_CYCLES = 41;  // with 4 a level, 4 (n - 1) + 45

  function automatic timing_t timing_of(input int c);
    return timing_t'(timing_mem[c]);
  endfunction

  function automatic pass_t pass_of(input int c, input int p);
    return pass_t'(pass_mem[int'(timing_of(c).first_pass)+p]);
  endfunction

  // The engine of a context issues groups in cycles 2e mod 4 after the reset.
  function automatic int slot_wait_at(input longint group_start, input logic engine, input longint release_at);
    return int'(((longint'(2 * int'(engine)) - (group_start - release_at)) % 4 + 4) % 4);
  endfunction

  // The events of context c, with the slot wait of each clean-up, for a last beat in last_beat.
  // With worst set, every clean-up takes the longest slot wait instead.
  function automatic events_t walk(input int c, input longint last_beat, input logic engine,
                                   input longint release_at, input logic worst);
    events_t events;
    timing_t timing;
    int levels;

    timing = timing_of(c);
    levels = int'(timing.levels);
    events = '{default: 0, cleanup_slot_waits: '{0, 0, 0, 0}, first_cleanup_wait: -1};
    for (int p = 0; p < int'(timing.passes); p++) begin
      pass_t word;
      word = pass_of(c, p);
      events.passes++;
      events.loop += COST_PASS;
      case (word.outcome)
        PASS_SWAP: begin
          if (word.k == 1) begin
            events.first_swaps++;
            events.loop += COST_FIRST_SWAP;
          end else begin
            events.later_swaps++;
            events.loop += COST_SWAP;
            if (p + 1 < int'(timing.passes) && pass_of(c, p + 1).outcome == PASS_KEEP) begin
              events.waits++;
              events.loop += COST_WAIT;
            end
          end
        end
        PASS_SWAP_CLEANUP, PASS_SWAP_OVERFLOW: begin
          events.saturated++;
          events.loop += COST_SATURATED;
        end
        default: ;
      endcase
      events.scaled += int'(word.scaled);
      events.d_saturated += int'(word.d_saturated);
      if (word.outcome inside {PASS_SIZE_CLEANUP, PASS_SWAP_CLEANUP}) begin
        int slot_wait;
        slot_wait = worst ? SLOT_WAITS - 1 : slot_wait_at(last_beat + longint'(events.loop + SLOT_OFFSET), engine,
                                                          release_at);
        events.cleanups++;
        events.cleanup_drops += int'(word.cleanup_drop);
        events.saturated_drops += int'(word.cleanup_drop && word.outcome == PASS_SWAP_CLEANUP);
        events.cleanup_slot_waits[slot_wait]++;
        if (events.first_cleanup_wait < 0) events.first_cleanup_wait = slot_wait;
        events.loop += slot_wait + COST_GROUP * (levels - 1) + CLEANUP_FIXED;
        if (word.cleanup_drop) events.loop -= CLEANUP_END_SAVED;
      end
    end
    return events;
  endfunction

  function automatic int final_slot_wait(input int c, input events_t events, input longint last_beat,
                                         input logic engine, input longint release_at);
    return slot_wait_at(last_beat + longint'(events.loop + SLOT_OFFSET), engine, release_at);
  endfunction

  function automatic int latency_without_slot(input int c, input events_t events);
    return events.loop + COST_GROUP * int'(timing_of(c).levels) + FIXED_CYCLES;
  endfunction

  function automatic int formula_latency(input int c, input events_t events, input int slot_wait);
    int latency;
    latency = latency_without_slot(c, events) + slot_wait;
    return latency < UNLOAD_FLOOR ? UNLOAD_FLOOR : latency;
  endfunction

  // A loop at cap C makes at most C swaps and runs at most max(1, ceil(C / 16)) clean-ups. A swap costs
  // at most 20 with its pass and wait, and a clean-up 4 (n - 1) + 25 with the swap that overflowed, its
  // repeated pass and the longest slot wait. The rest is 6 (n - 1) + 48.
  function automatic int cleanups_of(input int cap);
    return cap <= CLEANUP_SWAPS ? 1 : (cap + CLEANUP_SWAPS - 1) / CLEANUP_SWAPS;
  endfunction

  function automatic int worst_latency(input int levels, input int cap);
    return 6 * (levels - 1) + 20 * cap + 48 + cleanups_of(cap) * (COST_GROUP * (levels - 1) + 25);
  endfunction

  function automatic logic in_phase(input int c, input int phase);
    return c >= phase_first[phase] && c < phase_first[phase] + phase_count[phase];
  endfunction

  function automatic logic paced(input int c);
    return in_phase(c, PHASE_INTERVAL) || in_phase(c, PHASE_BACK_TO_BACK) || in_phase(c, PHASE_EVENTS);
  endfunction

  // Cycles to hold back the first beat of context c so that its final groups, or its first clean-up,
  // meet the planned slot wait. Its beats are taken back to back from this cycle on, by the engine in turn.
  function automatic int send_delay(input int c, input int wait_cycles);
    events_t events;
    longint last_beat;
    int wait_now;
    last_beat = cycle + IN_BEATS - 1;
    events = walk(c, last_beat, engine_turn, release_cycle, 1'b0);
    wait_now = events.cleanups > 0 ? events.first_cleanup_wait :
        final_slot_wait(c, events, last_beat, engine_turn, release_cycle);
    return ((wait_now - wait_cycles) % SLOT_WAITS + SLOT_WAITS) % SLOT_WAITS;
  endfunction

  // A context leaves no earlier than 50 cycles after the one before it.
  task automatic check_latency(input int c);
    events_t events;
    longint due;
    int slot_wait;

    events = walk(c, in_last_cycle[c], in_engine[c], in_release[c], 1'b0);
    timed_events[c] = events;
    slot_wait = final_slot_wait(c, events, in_last_cycle[c], in_engine[c], in_release[c]);
    due = in_last_cycle[c] + longint'(formula_latency(c, events, slot_wait));
    held[c] = due < previous_out_last + OUT_BEATS;
    if (held[c]) begin
      due = previous_out_last + OUT_BEATS;
    end else begin
      slot_waits_seen[slot_wait]++;
      if (latency_without_slot(c, events) + slot_wait < UNLOAD_FLOOR) floor_seen++;
    end
    if (planned_wait[c] >= 0 && events.cleanups > 0 && events.first_cleanup_wait != planned_wait[c])
      fail($sformatf("context %0d met clean-up slot wait %0d, planned %0d", c, events.first_cleanup_wait,
                     planned_wait[c]));
    if (planned_wait[c] >= 0 && events.cleanups == 0 && (held[c] || slot_wait != planned_wait[c]))
      fail($sformatf("context %0d met slot wait %0d%s, planned %0d", c, slot_wait,
                     held[c] ? " behind the context ahead" : "", planned_wait[c]));
    timed++;
    if (cycle != due) begin
      timed_mismatches++;
      fail($sformatf(
           "context %0d left %0d cycles after its last beat (cycle %0d, engine %0d, %0d after the reset), the events give %0d (%0d passes, swaps %0d at k = 1 and %0d above, %0d waits, %0d swaps beyond the words, %0d clean-ups with slot waits %0d %0d %0d %0d, %0d levels, slot wait %0d)",
           c,
           cycle - in_last_cycle[c],
           in_last_cycle[c],
           in_engine[c],
           in_last_cycle[c] - in_release[c],
           due - in_last_cycle[c],
           events.passes,
           events.first_swaps,
           events.later_swaps,
           events.waits,
           events.saturated,
           events.cleanups,
           events.cleanup_slot_waits[0],
           events.cleanup_slot_waits[1],
           events.cleanup_slot_waits[2],
           events.cleanup_slot_waits[3],
           timing_of(c).levels,
           slot_wait
           ));
    end
  endtask

  // CONDITIONS OF THE DIRECTED CONTEXTS
  // Read from the output beats and the status they carry, with the exemptions of the numerics note. The
  // model tells whether the basis is singular and whether a group was not made. A singular basis that
  // ends with DEGENERATE or OVERFLOW is excused both conditions, CAP the Lovasz condition, and CAP with a
  // group not made the size condition.
  task automatic check_conditions(input int c);
    mat_hdr_t hdr_in;
    lll_status_t status;
    logic singular;
    logic group_dropped;
    int n;

    hdr_in = mat_hdr_t'(hdr_mem[c][HDR_W-1:0]);
    status = out_status[c];
    n = 2 * int'(hdr_in.layers);
    singular = timing_of(c).singular;
    group_dropped = status.cap_reached && timing_of(c).dropped;
    directed_checked++;
    if (hdr_in.error) fail($sformatf("context %0d (directed) sent with the error mark", c));
    if (singular && (status.degenerate || status.overflow)) return;

    for (int j = 0; j < n && !group_dropped; j++) begin
      for (int k = j + 1; k < n; k++) begin
        longint magnitude;
        longint diagonal;
        magnitude = r_beats[j][k] < 0 ? -r_beats[j][k] : r_beats[j][k];
        diagonal = r_beats[j][j];
        // |R[j][k]| <= R[j][j] / 2 + R[j][j] / 64 + 2, times 64
        if (64 * magnitude > 33 * diagonal + 128) begin
          directed_broken++;
          fail($sformatf(
               "context %0d (directed): size condition broken, R[%0d][%0d] = %0d with R[%0d][%0d] = %0d",
               c, j, k, r_beats[j][k], j, j, r_beats[j][j]));
        end
      end
    end

    if (status.cap_reached) return;
    for (int k = 1; k < n; k++) begin
      longint b2;
      longint a2;
      longint c2;
      b2 = longint'(r_beats[k-1][k-1]) * r_beats[k-1][k-1];
      a2 = longint'(r_beats[k-1][k]) * r_beats[k-1][k];
      c2 = longint'(r_beats[k][k]) * r_beats[k][k];
      // 3 b^2 <= 4 (a^2 + c^2) + b^2 / 64 + 256, times 64
      if (192 * b2 > 256 * (a2 + c2) + b2 + 64 * 256) begin
        directed_broken++;
        fail($sformatf(
             "context %0d (directed): Lovasz condition broken at k = %0d, R[k-1][k-1] = %0d, R[k-1][k] = %0d, R[k][k] = %0d",
             c, k, r_beats[k-1][k-1], r_beats[k-1][k], r_beats[k][k]));
      end
    end
  endtask

  // WATCHDOG
  initial last_progress = 0;

  always @(posedge clk) begin
    if (sending && cycle - last_progress > WATCHDOG_CYCLES) begin
      fail($sformatf(
           "watchdog: no beat in or out for %0d cycles, %0d contexts due",
           WATCHDOG_CYCLES,
           expected.size()
           ));
      finish_test();
    end
    if (cycle > TIMEOUT_CYCLES) begin
      fail($sformatf("still running after %0d cycles", TIMEOUT_CYCLES));
      finish_test();
    end
  end

  // FIGURES AND RESULT
  task automatic finish_test();
    longint latency_worst;
    longint span;
    int interval;
    int first;
    int cap_seen[4];
    int overflow_seen;
    int degenerate_seen;
    int cap_degenerate_seen;
    int first_swaps_seen;
    int later_swaps_seen;
    int waits_seen;
    int saturated_seen;
    int saturated_drops_seen;
    int skipped_seen;
    int cleanups_seen;
    int cleanup_drops_seen;
    int scaled_seen;
    int d_saturated_seen;
    int cleanup_waits_seen[SLOT_WAITS];
    int held_seen;

    // latency at the 336-cycle cadence, cap 16, of contexts not held behind a slower one
    latency_worst = 0;
    first = phase_first[PHASE_INTERVAL];
    for (int c = first; c < first + phase_count[PHASE_INTERVAL]; c++) begin
      mat_hdr_t hdr;
      hdr = mat_hdr_t'(hdr_mem[c][HDR_W-1:0]);
      if (hdr.swap_cap == DEFAULT_SWAP_CAP && !held[c] &&
          out_last_cycle[c] - in_last_cycle[c] > latency_worst)
        latency_worst = out_last_cycle[c] - in_last_cycle[c];
    end

    // sustained interval over the slow contexts sent back to back, at both ends of the unit
    first = phase_first[PHASE_BACK_TO_BACK];
    span  = out_last_cycle[first+SLOW_CONTEXTS-1] - out_last_cycle[first];
    if (in_last_cycle[first+SLOW_CONTEXTS-1] - in_last_cycle[first] > span)
      span = in_last_cycle[first+SLOW_CONTEXTS-1] - in_last_cycle[first];
    interval = int'((span + SLOW_CONTEXTS - 2) / (SLOW_CONTEXTS - 1));

    // flags the plan asks for, as the unit reported them
    cap_seen = '{0, 0, 0, 0};
    overflow_seen = 0;
    degenerate_seen = 0;
    cap_degenerate_seen = 0;
    for (int c = 0; c < contexts; c++) begin
      lll_status_t status;
      mat_hdr_t hdr;
      if (!checked_ok[c]) continue;
      status = out_status[c];
      hdr = mat_hdr_t'(hdr_mem[c][HDR_W-1:0]);
      if (status.cap_reached) begin
        case (int'(hdr.swap_cap))
          0: cap_seen[0]++;
          1: cap_seen[1]++;
          16: cap_seen[2]++;
          default: cap_seen[3]++;
        endcase
      end
      overflow_seen += int'(status.overflow);
      degenerate_seen += int'(status.degenerate);
      cap_degenerate_seen += int'(status.cap_reached && status.degenerate);
    end

    $display("tb_lll: %0d of %0d contexts checked, %0d differ from the model, %0d lost to resets",
             checked, contexts, mismatches, lost);
    $display("tb_lll: CAP at caps 0, 1, 16 and 255: %0d %0d %0d %0d, OVERFLOW %0d, DEGENERATE %0d",
             cap_seen[0], cap_seen[1], cap_seen[2], cap_seen[3], overflow_seen, degenerate_seen);
    $display("tb_lll: CAP and DEGENERATE together %0d", cap_degenerate_seen);
    $display("tb_lll: monitor checked %0d contexts, %0d failed its invariants", monitor_checked,
             monitor_failed);
    $display("FIGURE lll_latency_worst %0d cycles", latency_worst);
    $display("FIGURE lll_interval %0d cycles", interval);
    $display("FIGURE lll_latency_bound %0d cycles", worst_latency(MAX_LEVELS, DEFAULT_SWAP_CAP));

    // latency against the events, and the bound over the cap
    first_swaps_seen = 0;
    later_swaps_seen = 0;
    waits_seen = 0;
    saturated_seen = 0;
    saturated_drops_seen = 0;
    skipped_seen = 0;
    cleanups_seen = 0;
    cleanup_drops_seen = 0;
    scaled_seen = 0;
    d_saturated_seen = 0;
    cleanup_waits_seen = '{0, 0, 0, 0};
    held_seen = 0;
    for (int c = 0; c < contexts; c++) begin
      events_t  events;
      mat_hdr_t hdr;
      int       latency_bound;
      events = walk(c, 0, 1'b0, 0, 1'b1);
      hdr = mat_hdr_t'(hdr_mem[c][HDR_W-1:0]);
      latency_bound = worst_latency(int'(timing_of(c).levels), int'(hdr.swap_cap));
      if (hdr.swap_cap <= CAP_W'(DEFAULT_SWAP_CAP) && formula_latency(c, events, SLOT_WAITS - 1) > latency_bound)
        fail($sformatf("context %0d: events of %0d cycles above the bound %0d of its cap %0d", c,
                       formula_latency(c, events, SLOT_WAITS - 1), latency_bound, hdr.swap_cap));
      if (!paced(c) || out_last_cycle[c] == 0) continue;
      events = timed_events[c];
      first_swaps_seen += int'(events.first_swaps != 0);
      later_swaps_seen += int'(events.later_swaps != 0);
      waits_seen += int'(events.waits != 0);
      saturated_seen += int'(events.saturated != 0);
      saturated_drops_seen += int'(events.saturated_drops != 0);
      skipped_seen += int'(timing_of(c).skipped != 0);
      cleanups_seen += int'(events.cleanups != 0);
      cleanup_drops_seen += int'(events.cleanup_drops != 0);
      scaled_seen += int'(events.scaled != 0);
      d_saturated_seen += int'(events.d_saturated != 0);
      for (int w = 0; w < SLOT_WAITS; w++) cleanup_waits_seen[w] += events.cleanup_slot_waits[w];
      held_seen += int'(held[c]);
    end
    $display(
        "tb_lll: %0d paced contexts timed, %0d off their events; with swaps at k = 1 %0d, above %0d, waits %0d, swaps beyond the words %0d (%0d ending the loop), overflowing final groups %0d, clean-ups %0d, clean-ups that drop a group %0d, scaled swaps %0d, saturated d %0d; slot waits 0 to 3 %0d %0d %0d %0d, of clean-ups %0d %0d %0d %0d, at the unload floor %0d, held behind the context ahead %0d",
        timed, timed_mismatches, first_swaps_seen, later_swaps_seen, waits_seen, saturated_seen,
        saturated_drops_seen, skipped_seen, cleanups_seen, cleanup_drops_seen, scaled_seen, d_saturated_seen, slot_waits_seen[0],
        slot_waits_seen[1], slot_waits_seen[2], slot_waits_seen[3], cleanup_waits_seen[0], cleanup_waits_seen[1],
        cleanup_waits_seen[2], cleanup_waits_seen[3], floor_seen, held_seen);
    $display("tb_lll: latency bound %0d at the default cap, budget %0d", worst_latency(MAX_LEVELS, DEFAULT_SWAP_CAP),
             LLL_BUDGET);
    $display("tb_lll: %0d directed contexts checked against both conditions, %0d breaks", directed_checked,
             directed_broken);
    $display("tb_lll: %0d contexts with an update or group not made for T^-1 matched the model",
             tinv_over_seen);
    if (worst_latency(MAX_LEVELS, DEFAULT_SWAP_CAP) > LLL_BUDGET)
      fail($sformatf("latency bound %0d at the default cap above the budget of %0d",
                     worst_latency(MAX_LEVELS, DEFAULT_SWAP_CAP), LLL_BUDGET));
    if (latency_worst > worst_latency(MAX_LEVELS, DEFAULT_SWAP_CAP))
      fail($sformatf("latency %0d above the bound %0d", latency_worst, worst_latency(MAX_LEVELS, DEFAULT_SWAP_CAP)));
    if (timed != phase_count[PHASE_INTERVAL] + phase_count[PHASE_BACK_TO_BACK] + phase_count[PHASE_EVENTS])
      fail($sformatf("%0d of %0d paced contexts timed", timed,
                     phase_count[PHASE_INTERVAL] + phase_count[PHASE_BACK_TO_BACK] + phase_count[PHASE_EVENTS]));
    if (first_swaps_seen == 0 || later_swaps_seen == 0 || waits_seen == 0 || saturated_seen == 0 ||
        saturated_drops_seen == 0 || skipped_seen == 0 ||
        slot_waits_seen[3] == 0 || floor_seen == 0 || cleanups_seen == 0 || cleanup_drops_seen == 0 ||
        cleanup_waits_seen[1] == 0 || cleanup_waits_seen[3] == 0 ||
        scaled_seen == 0 || d_saturated_seen == 0)
      fail("a latency event was never timed");
    if (directed_checked == 0) fail("no directed context checked against the conditions");
    if (tinv_over_seen == 0) fail("no context with an update or group not made for T^-1 matched the model");

    if (latency_worst > LLL_LAT_MAX)
      fail($sformatf("latency %0d above %0d", latency_worst, LLL_LAT_MAX));
    if (latency_worst == 0) fail("no latency measured");
    if (interval > MATRIX_INTERVAL)
      fail($sformatf("interval %0d above %0d", interval, MATRIX_INTERVAL));
    if (interval <= 0) fail("no interval measured");

    // Each of the two resets cuts the context it lands in and may take a few before it.
    if (checked + lost != contexts || lost < 2 || lost > 8)
      fail($sformatf("%0d checked and %0d lost of %0d contexts", checked, lost, contexts));
    if (mismatches != 0) fail($sformatf("%0d contexts differ from the model", mismatches));
    if (monitor_failed != 0 || monitor_checked != checked)
      fail($sformatf(
           "monitor: %0d passed, %0d failed, %0d checked here",
           monitor_checked,
           monitor_failed,
           checked
           ));
    if (cap_seen[0] == 0 || cap_seen[1] == 0 || cap_seen[2] == 0 || overflow_seen == 0 ||
        degenerate_seen == 0 || cap_degenerate_seen == 0)
      fail("a status flag of the plan was never reported");

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", failures);
    $finish;
  endtask

endmodule
