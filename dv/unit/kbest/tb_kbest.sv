module tb_kbest;
  import tgl_pkg::*;

  localparam int MAX_RES = 8192;
  localparam int FIRST_RE = 64;
  localparam int WATCHDOG = 1000;
  localparam int QUEUE = 4;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  tgl_ctl_if ctl ();
  tgl_ctr_if ctr ();
  tgl_kb_ld_if ld ();
  tgl_cand_if cand ();

  tgl_kbest u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .ctr  (ctr),
      .ld   (ld),
      .cand (cand)
  );

  // VECTORS
  int                                     re_count = 0;
  int                                     run_count = 0;
  logic      [   LAYER_W-1:0]             re_layers     [MAX_RES];
  logic      [       K_W-1:0]             re_k          [MAX_RES];
  mod_e                                   re_mod        [MAX_RES];
  logic      [MAX_LEVELS-1:0][DATA_W-1:0] re_center     [MAX_RES];
  kb_level_t                              re_level      [MAX_RES] [MAX_LEVELS];
  cand_t                                  re_expect     [MAX_RES] [     MAX_K];
  int                                     re_run        [MAX_RES];
  int                                     run_first     [MAX_RES];
  int                                     run_size      [MAX_RES];

  // Reads one file of I, L and C lines and groups its REs into runs of run_res.
  task automatic read_vectors(input string path, input int run_res);
    int                handle;
    int                first;
    int                level;
    int                rank;
    int                layers;
    int                k;
    int                modulation;
    string             line;
    logic      [255:0] wide;
    kb_level_t         level_word;
    cand_t             cand_word;

    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open vector file %s", path);
    first = re_count;
    while ($fgets(
        line, handle
    ) > 0) begin
      if (line.len() < 2) continue;
      if (line.substr(0, 0) == "I") begin
        if (re_count == MAX_RES) $fatal(1, "more than %0d REs", MAX_RES);
        void'($sscanf(line, "I %h %h %h %h", layers, k, modulation, wide));
        re_layers[re_count] = LAYER_W'(layers);
        re_k[re_count] = K_W'(k);
        re_mod[re_count] = mod_e'(modulation);
        re_center[re_count] = wide;
        re_count++;
      end else if (line.substr(0, 0) == "L") begin
        void'($sscanf(line, "L %h %h", level, level_word));
        re_level[re_count-1][level] = level_word;
      end else if (line.substr(0, 0) == "C") begin
        void'($sscanf(line, "C %h %h", rank, cand_word));
        re_expect[re_count-1][rank] = cand_word;
      end else begin
        $fatal(1, "bad line in %s: %s", path, line);
      end
    end
    $fclose(handle);

    for (int re = first; re < re_count; re++) begin
      if ((re - first) % run_res == 0) begin
        run_first[run_count] = re;
        run_size[run_count]  = 0;
        run_count++;
      end
      re_run[re] = run_count - 1;
      run_size[run_count-1]++;
      for (int l = 0; l < MAX_LEVELS; l++) begin
        if (re_level[re][l] !== re_level[run_first[run_count-1]][l])
          $fatal(1, "%s: RE %0d differs from its run in level %0d", path, re - first, l);
      end
    end
    $display("read %0d REs from %s in runs of %0d", re_count - first, path, run_res);
  endtask

  // STIMULUS COVERAGE
  // Every K, layer count and modulation must appear, and the summary counts lists with equal
  // metrics and REs whose initial centers lie outside the bounds of an active level.
  task automatic cover_vectors();
    int seen_k[MAX_K+1];
    int seen_layers[MAX_LAYERS+1];
    int seen_mod[4];
    int ties;
    int outside;
    int zmin;
    int zmax;
    int center;
    logic tie;
    logic out;

    for (int i = 0; i <= MAX_K; i++) seen_k[i] = 0;
    for (int i = 0; i <= MAX_LAYERS; i++) seen_layers[i] = 0;
    for (int i = 0; i < 4; i++) seen_mod[i] = 0;
    ties = 0;
    outside = 0;
    for (int re = 0; re < re_count; re++) begin
      seen_k[re_k[re]]++;
      seen_layers[re_layers[re]]++;
      seen_mod[re_mod[re]]++;
      tie = 1'b0;
      for (int i = 1; i < MAX_K; i++) begin
        if (re_expect[re][i].valid && re_expect[re][i].metric == re_expect[re][i-1].metric)
          tie = 1'b1;
      end
      out = 1'b0;
      for (int l = 0; l < 2 * int'(re_layers[re]); l++) begin
        zmin   = int'(signed'(re_level[re][l].zmin));
        zmax   = int'(signed'(re_level[re][l].zmax));
        center = int'(signed'(re_center[re][l]));
        if (center < zmin * 256 - 128 || center >= zmax * 256 + 128) out = 1'b1;
      end
      ties += int'(tie);
      outside += int'(out);
    end
    for (int i = 1; i <= MAX_K; i++) begin
      if (seen_k[i] == 0) $fatal(1, "the vectors have no RE with K = %0d", i);
    end
    for (int i = 1; i <= MAX_LAYERS; i++) begin
      if (seen_layers[i] == 0) $fatal(1, "the vectors have no RE with %0d layers", i);
    end
    for (int i = 0; i < 4; i++) begin
      if (seen_mod[i] == 0) $fatal(1, "the vectors have no RE of modulation %0d", i);
    end
    $display(
        "vectors: %0d REs, %0d lists with equal metrics, %0d REs with centers outside the bounds",
        re_count, ties, outside);
  endtask

  // SCHEDULE
  // Runs alternate cache entries. The trigger of a run lies at least LOAD_LEAD before its first RE,
  // after the last RE of the previous run on the same entry, and after the trigger of the run
  // before, since every level port takes one load a cycle.
  int re_time    [MAX_RES];
  int run_trigger[MAX_RES];

  task automatic plan(input int gap_percent);
    int next;
    int latest;
    int earliest;
    int re;

    next = FIRST_RE;
    re   = 0;
    for (int run = 0; run < run_count; run++) begin
      earliest = 0;
      if (run >= 2) earliest = re_time[run_first[run-2]+run_size[run-2]-1] - ROT_LAT + 1;
      if (run >= 1 && earliest <= run_trigger[run-1]) earliest = run_trigger[run-1] + 1;
      while (next - ROT_LAT - LOAD_LEAD < earliest) next += RE_CYCLES;
      if (int'($urandom % 100) < gap_percent) next += RE_CYCLES * int'($urandom_range(1, 4));
      latest = next - ROT_LAT - LOAD_LEAD;
      if (earliest < latest - 2 * RE_CYCLES) earliest = latest - 2 * RE_CYCLES;
      if (earliest < 0) earliest = 0;
      run_trigger[run] = latest - int'($urandom_range(0, latest - earliest));
      for (int i = 0; i < run_size[run]; i++) begin
        re_time[re] = next;
        next += RE_CYCLES;
        re++;
      end
    end
  endtask

  // DRIVE
  int     now = 0;
  int     sent = 0;
  int     next_re = 0;
  int     errors = 0;
  re_sb_t sent_sb     [MAX_RES];

  function automatic re_sb_t draw_sb(input int re);
    re_sb_t sb;
    sb = re_sb_t'({$urandom, $urandom, $urandom, $urandom});
    sb.re_index = RE_IDX_W'(re);
    sb.entry = re_run[re][0];
    sb.lane = re[0];
    sb.first_of_run = re == run_first[re_run[re]];
    sb.layers = re_layers[re];
    sb.k = re_k[re];
    sb.modulation = re_mod[re];
    return sb;
  endfunction

  // Inputs set at a falling edge are taken at the next rising edge, which is cycle now + 1. Outputs
  // seen at a falling edge are taken at that edge too, so they count as cycle now + 1.
  always @(negedge clk) begin
    re_sb_t sb;
    now <= now + 1;
    ctr.valid <= 1'b0;
    ld.valid <= '0;
    if (rst_n) begin
      if (next_re < re_count && re_time[next_re] == now + 1) begin
        sb = draw_sb(next_re);
        ctr.valid <= 1'b1;
        ctr.sb <= sb;
        sent_sb[next_re] <= sb;
        ctr.center <= re_center[next_re];
        next_re <= next_re + 1;
      end
      for (int run = 0; run < run_count; run++) begin
        for (int s = 0; s < MAX_LEVELS; s++) begin
          if (run_trigger[run] + stage_start(s) + LOAD_SLACK == now + 1) begin
            ld.valid[MAX_LEVELS-1-s] <= 1'b1;
            ld.entry[MAX_LEVELS-1-s] <= run[0];
            ld.data[MAX_LEVELS-1-s]  <= re_level[run_first[run]][MAX_LEVELS-1-s];
          end
        end
      end
    end
  end

  // STAGE TIMING
  logic [LANES-1:0][MAX_LEVELS-1:0] stage_out;
  int stage_queue[LANES][MAX_LEVELS+1][QUEUE];
  int stage_head[LANES][MAX_LEVELS+1];
  int stage_tail[LANES][MAX_LEVELS+1];
  int root_min = 1 << 30;
  int root_max = 0;
  int inner_min = 1 << 30;
  int inner_max = 0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_probe_lane
    for (genvar s = 0; s < MAX_LEVELS; s++) begin : g_probe_stage
      assign stage_out[lane][s] = u_dut.g_lane[lane].g_stage[s].u_stage.out_path.start;
    end
  end

  // An input seen at a falling edge was taken at the rising edge before it, cycle now.
  always @(negedge clk) begin
    int latency;
    if (rst_n) begin
      if (ctr.valid) begin
        stage_queue[ctr.sb.lane][0][stage_tail[ctr.sb.lane][0]%QUEUE] = now;
        stage_tail[ctr.sb.lane][0]++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        for (int s = 0; s < MAX_LEVELS; s++) begin
          if (stage_out[lane][s]) begin
            if (stage_head[lane][s] == stage_tail[lane][s]) begin
              $error("lane %0d stage %0d: survivors without an RE", lane, s);
              errors++;
            end else begin
              latency = now + 1 - stage_queue[lane][s][stage_head[lane][s]%QUEUE];
              stage_head[lane][s]++;
              if (s == 0) begin
                root_min = (latency < root_min) ? latency : root_min;
                root_max = (latency > root_max) ? latency : root_max;
              end else begin
                inner_min = (latency < inner_min) ? latency : inner_min;
                inner_max = (latency > inner_max) ? latency : inner_max;
              end
              if (latency != ((s == 0) ? KB_ROOT_LAT : KB_STAGE_LAT)) begin
                $error("lane %0d stage %0d: first survivor after %0d cycles", lane, s, latency);
                errors++;
              end
            end
            stage_queue[lane][s+1][stage_tail[lane][s+1]%QUEUE] = now + 1;
            stage_tail[lane][s+1]++;
          end
        end
      end
    end
  end

  // CHECK
  int checked = 0;
  int beat = 0;
  int current = -1;
  int total_min = 1 << 30;
  int total_max = 0;

  always @(negedge clk) begin
    int latency;
    if (rst_n && ctr.valid) sent++;
    if (rst_n && cand.valid) begin
      if (cand.first) begin
        if (beat != 0) begin
          $error("list of RE %0d cut after %0d beats", current, beat);
          errors++;
        end
        current = int'(cand.sb.re_index);
        if (checked >= sent) begin
          $error("list without an RE");
          errors++;
        end else if (current != checked) begin
          $error("list of RE %0d where RE %0d was due", current, checked);
          errors++;
          current = checked;
        end
        latency   = now + 1 - re_time[current];
        total_min = (latency < total_min) ? latency : total_min;
        total_max = (latency > total_max) ? latency : total_max;
        if (latency != KB_LAT) begin
          $error("RE %0d: list after %0d cycles", current, latency);
          errors++;
        end
        beat = 0;
        checked++;
      end else if (beat == 0) begin
        $error("beat without a first beat");
        errors++;
      end
      if (current >= 0) begin
        if (cand.sb !== sent_sb[current]) begin
          $error("RE %0d: sideband changed", current);
          errors++;
        end
        if (cand.last != (beat == LIST_BEATS - 1)) begin
          $error("RE %0d: last on beat %0d", current, beat);
          errors++;
        end
        for (int i = 0; i < CAND_PER_BEAT; i++) begin
          if (cand.cand[i] !== re_expect[current][CAND_PER_BEAT*beat+i]) begin
            $error("RE %0d rank %0d: got %h expected %h (layers %0d K %0d)", current,
                   CAND_PER_BEAT * beat + i, cand.cand[i],
                   re_expect[current][CAND_PER_BEAT*beat+i], re_layers[current], re_k[current]);
            errors++;
          end
        end
      end
      beat = (beat + 1) % LIST_BEATS;
    end else if (rst_n && beat != 0) begin
      $error("RE %0d: gap inside the list", current);
      errors++;
      beat = 0;
    end
  end

  // SEQUENCE
  initial begin
    string dump_file;
    string runs_file;
    int    gap_percent;
    int    idle;

    ctl.dp_reset = 1'b0;
    ctl.flush = 1'b0;
    ctl.drain_req = 1'b0;
    ctr.valid = 1'b0;
    ctr.sb = '0;
    ctr.center = '0;
    ld.valid = '0;
    ld.entry = '0;
    for (int l = 0; l < MAX_LEVELS; l++) ld.data[l] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s <= MAX_LEVELS; s++) begin
        stage_head[lane][s] = 0;
        stage_tail[lane][s] = 0;
      end
    end

    if ($value$plusargs("DUMP=%s", dump_file)) read_vectors(dump_file, 1);
    if ($value$plusargs("RUNS=%s", runs_file)) read_vectors(runs_file, RUN_RES);
    if (re_count == 0) $fatal(1, "no vectors, give +DUMP=FILE and/or +RUNS=FILE");
    if (!$value$plusargs("GAP_PERCENT=%d", gap_percent)) gap_percent = 10;
    cover_vectors();
    plan(gap_percent);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    idle  = 0;
    while (checked < re_count && idle < WATCHDOG) begin
      @(posedge clk);
      idle = (cand.valid || ctr.valid) ? 0 : idle + 1;
    end
    repeat (8) @(posedge clk);

    $display("lists checked: %0d of %0d REs in %0d runs", checked, re_count, run_count);
    $display("latency: root stage %0d..%0d, other stages %0d..%0d, centers to list %0d..%0d cycles",
             root_min, root_max, inner_min, inner_max, total_min, total_max);
    if (checked != re_count) begin
      $error("%0d lists missing", re_count - checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
