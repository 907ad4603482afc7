// Unit test of the LLR unit against the bit-true model's LLRs and candidate lists.
module tb_llr
  import tgl_pkg::*;
#(
    parameter bit LR_EN   = 1'b1,
    parameter bit ITER_EN = 1'b1
) (
    output logic done,
    output int   failures
);

  // VECTORS
  localparam int MAX_RUNS = 256;
  localparam int RES_PER_RUN = 12;
  localparam int MAX_RES = MAX_RUNS * RES_PER_RUN;
  localparam int RE_WORD_W = 12 + 512;
  localparam int LOAD_BEATS = LLR_LD_BEATS_LR;
  localparam int CAND_W = $bits(cand_t);
  localparam int LLR_BITS = MAX_LAYERS * 8 * LLR_W;
  localparam int STORE_W = MAX_K + MAX_K * LABEL_W + MAX_K * DELTA_W + LLR_SCALE_W;
  localparam string NAME = LR_EN ? "tb_llr (reduction)" : "tb_llr";

  logic [31:0] run_count[1];
  logic [PREP_W-1:0] load_mem[MAX_RUNS*LOAD_BEATS];
  logic [RE_WORD_W-1:0] re_mem[MAX_RES];
  logic [MAX_K*CAND_W-1:0] cand_mem[MAX_RES];
  logic [LLR_BITS-1:0] llr_mem[MAX_RES];
  logic [STORE_W-1:0] store_mem[MAX_RES];
  string vector_dir;
  int runs;
  int reset_run;  // run cut short by a datapath reset

  // The unit without reduction sees T = I and is checked against the plain LLRs.
  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/unit_vectors/rotllr";
    $readmemh({vector_dir, "/count.hex"}, run_count);
    runs = int'(run_count[0]);
    if (runs < 1 || runs > MAX_RUNS) $fatal(1, "%s: %0d runs in %s", NAME, runs, vector_dir);
    $readmemh({vector_dir, "/llr_load.hex"}, load_mem, 0, runs * LOAD_BEATS - 1);
    $readmemh({vector_dir, "/re.hex"}, re_mem, 0, runs * RES_PER_RUN - 1);
    $readmemh({vector_dir, "/cand.hex"}, cand_mem, 0, runs * RES_PER_RUN - 1);
    $readmemh({vector_dir, LR_EN ? "/llr_lr.hex" : "/llr.hex"}, llr_mem, 0, runs * RES_PER_RUN - 1);
    $readmemh({vector_dir, "/store_lr.hex"}, store_mem, 0, runs * RES_PER_RUN - 1);
  end

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #1.356 clk = !clk;

  // DUT
  tgl_ctl_if ctl ();
  tgl_cand_if cand_bus ();
  tgl_llr_ld_if ld_bus ();
  tgl_res_if res_bus ();
  tgl_rel_if rel_bus ();
  tgl_store_if store_bus ();

  tgl_llr #(
      .LR_EN  (LR_EN),
      .ITER_EN(ITER_EN)
  ) u_llr (
      .clk   (clk),
      .rst_n (rst_n),
      .ctl   (ctl),
      .cand  (cand_bus),
      .llr_ld(ld_bus),
      .res   (res_bus),
      .rel   (rel_bus),
      .store (store_bus)
  );

  assign ctl.flush      = 1'b0;
  assign ctl.drain_req  = 1'b0;
  assign ctl.drain_done = 1'b0;

  // LOADS
  // T comes only in reduction builds, and its rows may arrive in any order after beat 0.
  task automatic load_context(input int run, input logic entry);
    int order[$];
    for (int beat = 1; beat < LOAD_BEATS; beat++) order.push_back(beat);
    order.shuffle();
    order.push_front(0);
    for (int i = 0; i < (LR_EN ? LOAD_BEATS : 1); i++) begin
      ld_bus.valid <= 1'b1;
      ld_bus.entry <= entry;
      ld_bus.beat  <= LLR_LD_BEAT_W'(order[i]);
      ld_bus.data  <= load_mem[run*LOAD_BEATS+order[i]];
      @(posedge clk);
    end
    ld_bus.valid <= 1'b0;
    ld_bus.data  <= 'x;
  endtask

  // LISTS
  re_sb_t sent_sb [$];
  int     pending [$];  // RE numbers whose LLRs are due
  int     sent;
  int     dropped;

  task automatic drive_run(input int run, input int stop_after);
    for (int i = 0; i < RES_PER_RUN; i++) begin
      logic   [RE_WORD_W-1:0] word;
      re_sb_t                 sb;
      int                     gap;
      word            = re_mem[run*RES_PER_RUN+i];
      sb              = re_sb_t'({$urandom, $urandom, $urandom});
      sb.slot         = SLOT_W'(run);
      sb.bank         = 1'(run % 2);
      sb.entry        = 1'(run % 2);
      sb.first_of_run = i == 0;
      sb.last_of_job  = i == RES_PER_RUN - 1;
      sb.modulation   = mod_e'(word[523:522]);
      sb.ports        = word[521:517];
      sb.layers       = word[516:513];
      sb.erasure      = word[512];
      sb.pass         = (run % 3 == 1) ? PASS_STORE : pass_e'($urandom_range(0, 3));
      sent_sb.push_back(sb);
      pending.push_back(run * RES_PER_RUN + i);
      sent++;
      for (int beat = 0; beat < LIST_BEATS; beat++) begin
        cand_bus.valid <= 1'b1;
        cand_bus.first <= beat == 0;
        cand_bus.last  <= beat == LIST_BEATS - 1;
        cand_bus.sb    <= sb;
        for (int c = 0; c < CAND_PER_BEAT; c++) begin
          cand_bus.cand[c] <= cand_mem[run*RES_PER_RUN+i][(CAND_PER_BEAT*beat+c)*CAND_W+:CAND_W];
        end
        @(posedge clk);
      end
      if (i == stop_after) begin
        cand_bus.valid <= 1'b0;
        datapath_reset();
        return;
      end
      // Valid drops only over a gap, so the next list's first beat is the only write in this step.
      gap = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 3) : 0;
      if (gap != 0) begin
        cand_bus.valid <= 1'b0;
        cand_bus.cand  <= 'x;
        repeat (gap) @(posedge clk);
      end
    end
  endtask

  // The lists still in the pipe are lost, and the next run reloads its context.
  task automatic datapath_reset();
    repeat ($urandom_range(0, LLR_LAT)) @(posedge clk);
    ctl.dp_reset <= 1'b1;
    @(posedge clk);
    ctl.dp_reset <= 1'b0;
    @(posedge clk);
    dropped += pending.size();
    pending.delete();
    sent_sb.delete();
  endtask

  // STIMULUS
  initial begin
    done = 1'b0;
    failures = 0;
    sent = 0;
    dropped = 0;
    reset_run = runs / 3;
    ctl.dp_reset = 1'b0;
    cand_bus.valid = 1'b0;
    ld_bus.valid = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_context(0, 1'b0);
    repeat ($urandom_range(0, 8)) @(posedge clk);
    for (int run = 0; run < runs; run++) begin
      if (run == reset_run) begin
        drive_run(run, $urandom_range(0, RES_PER_RUN - 1));
        if (run + 1 < runs) load_context(run + 1, 1'(((run + 1) % 2)));
        continue;
      end
      fork
        drive_run(run, RES_PER_RUN);
        begin
          // The other entry is free 25 cycles after the previous run's last list. Its nine load beats end
          // within the 48 cycles of this run's lists, so the next run follows the last list at once.
          repeat (25 + $urandom_range(0, 12)) @(posedge clk);
          if (run + 1 < runs) load_context(run + 1, 1'(((run + 1) % 2)));
        end
      join
    end
    cand_bus.valid <= 1'b0;
    repeat (LLR_LAT + 4) @(posedge clk);
    finish_test();
  end

  // CHECK
  int results;
  int mismatches;
  int releases;
  int last_results;  // results that end a job
  int extra_errors;

  always @(posedge clk) begin
    if (rst_n && res_bus.valid) begin
      if (pending.size() == 0) begin
        $error("%s: LLRs without a list", NAME);
        extra_errors++;
      end else begin
        re_sb_t expected_sb;
        logic context_error;
        logic [PERM_W-1:0] expected_perm;
        int number;
        number = pending.pop_front();
        expected_sb = sent_sb.pop_front();
        context_error = load_mem[number/RES_PER_RUN*LOAD_BEATS][0];
        expected_perm = load_mem[number/RES_PER_RUN*LOAD_BEATS][$bits(llr_base_t)-1-:PERM_W];
        expected_sb.error = expected_sb.error || context_error;
        if (expected_sb.last_of_job) last_results++;
        if (res_bus.sb !== expected_sb) begin
          $error("%s: RE %0d sideband differs", NAME, number);
          extra_errors++;
        end
        if (res_bus.perm !== expected_perm) begin
          $error("%s: RE %0d permutation differs", NAME, number);
          extra_errors++;
        end
        if (ITER_EN && expected_sb.pass == PASS_STORE)
          check_store(number, expected_sb, expected_perm);
        else if (store_bus.valid !== 1'b0) begin
          $error("%s: RE %0d of pass %0d gives a store beat", NAME, number, expected_sb.pass);
          extra_errors++;
        end
        if (res_bus.llr !== llr_mem[number]) begin
          mismatches++;
          if (mismatches <= 10) begin
            for (int l = 0; l < MAX_LAYERS; l++) begin
              for (int b = 0; b < 8; b++) begin
                if (res_bus.llr[l][b] !== llr_mem[number][64*l+8*b+:8]) begin
                  $error("%s: RE %0d layer %0d bit %0d got %0d expected %0d", NAME, number, l, b,
                         $signed(res_bus.llr[l][b]), $signed(llr_mem[number][64*l+8*b+:8]));
                end
              end
            end
          end
        end
      end
      results++;
    end
    if (rst_n && rel_bus.valid) releases++;
    if (rst_n && store_bus.valid && !res_bus.valid) begin
      $error("%s: store beat without a result", NAME);
      extra_errors++;
    end
  end

  // The expected word is cand_valid, bits, delta and scale, most significant first.
  int stores;
  int store_mismatches;

  task automatic check_store(input int number, input re_sb_t expected_sb,
                             input logic [PERM_W-1:0] expected_perm);
    logic [STORE_W-1:0] word;
    word = store_mem[number];
    stores++;
    if (store_bus.valid !== 1'b1) begin
      $error("%s: RE %0d of a store job gives no store beat", NAME, number);
      store_mismatches++;
      return;
    end
    if (store_bus.sb !== expected_sb || store_bus.perm !== expected_perm) begin
      $error("%s: RE %0d store beat sideband or permutation differs", NAME, number);
      store_mismatches++;
    end
    if (store_bus.scale !== word[0+:LLR_SCALE_W]) begin
      $error("%s: RE %0d scale got %0d expected %0d", NAME, number, store_bus.scale,
             word[0+:LLR_SCALE_W]);
      store_mismatches++;
    end
    if (store_bus.cand_valid !== word[STORE_W-1-:MAX_K]) begin
      $error("%s: RE %0d cand_valid got %b expected %b", NAME, number, store_bus.cand_valid,
             word[STORE_W-1-:MAX_K]);
      store_mismatches++;
    end
    for (int c = 0; c < MAX_K; c++) begin
      if (store_bus.bits[c] !== word[LLR_SCALE_W+MAX_K*DELTA_W+LABEL_W*c+:LABEL_W]) begin
        $error("%s: RE %0d candidate %0d bits got %h expected %h", NAME, number, c,
               store_bus.bits[c], word[LLR_SCALE_W+MAX_K*DELTA_W+LABEL_W*c+:LABEL_W]);
        store_mismatches++;
      end
      if (store_bus.delta[c] !== word[LLR_SCALE_W+DELTA_W*c+:DELTA_W]) begin
        $error("%s: RE %0d candidate %0d delta got %0d expected %0d", NAME, number, c,
               store_bus.delta[c], word[LLR_SCALE_W+DELTA_W*c+:DELTA_W]);
        store_mismatches++;
      end
    end
  endtask

  task automatic finish_test();
    if (results + dropped != sent || pending.size() != 0 || sent < runs * (RES_PER_RUN - 1)) begin
      $error("%s: %0d results and %0d lost for %0d REs sent", NAME, results, dropped, sent);
      failures++;
    end
    if (releases != last_results || releases < runs - 1) begin
      $error("%s: %0d releases for %0d jobs", NAME, releases, last_results);
      failures++;
    end
    if (extra_errors != 0) begin
      $error("%s: %0d sideband, permutation or count errors", NAME, extra_errors);
      failures++;
    end
    if (mismatches != 0) begin
      $error("%s: %0d of %0d REs differ from the model", NAME, mismatches, results);
      failures++;
    end
    if (store_mismatches != 0 || (ITER_EN && stores < RES_PER_RUN * (runs / 3 - 1))) begin
      $error("%s: %0d store beat errors in %0d store REs", NAME, store_mismatches, stores);
      failures++;
    end
    $display(
        "%s: %0d REs checked, %0d differ, %0d store beats checked, %0d releases, %0d lost to the datapath reset",
        NAME, results, mismatches, stores, releases, dropped);
    done = 1'b1;
  endtask

endmodule
