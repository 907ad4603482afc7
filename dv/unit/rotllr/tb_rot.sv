// Unit test of the rotation unit against the bit-true model's centers.
module tb_rot
  import tgl_pkg::*;
(
    output logic done,
    output int   failures
);

  // VECTORS
  localparam int MAX_RUNS = 256;
  localparam int RES_PER_RUN = 12;
  localparam int MAX_RES = MAX_RUNS * RES_PER_RUN;
  localparam int RE_WORD_W = 12 + 512;

  logic [31:0] run_count[1];
  logic [PREP_W-1:0] load_mem[MAX_RUNS*ROT_BEATS];
  logic [RE_WORD_W-1:0] re_mem[MAX_RES];
  logic [MAX_LEVELS*DATA_W-1:0] centers_mem[MAX_RES];
  string vector_dir;
  int runs;
  int reset_run;  // run cut short by a datapath reset

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/unit_vectors/rotllr";
    $readmemh({vector_dir, "/count.hex"}, run_count);
    runs = int'(run_count[0]);
    if (runs < 1 || runs > MAX_RUNS) $fatal(1, "tb_rot: %0d runs in %s", runs, vector_dir);
    $readmemh({vector_dir, "/rot_load.hex"}, load_mem, 0, runs * ROT_BEATS - 1);
    $readmemh({vector_dir, "/re.hex"}, re_mem, 0, runs * RES_PER_RUN - 1);
    $readmemh({vector_dir, "/centers.hex"}, centers_mem, 0, runs * RES_PER_RUN - 1);
  end

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #1.356 clk = !clk;

  // DUT
  tgl_ctl_if ctl ();
  tgl_re_if re_bus ();
  tgl_rot_ld_if ld_bus ();
  tgl_ctr_if ctr_bus ();

  tgl_rot u_rot (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .re   (re_bus),
      .rot_ld(ld_bus),
      .ctr  (ctr_bus)
  );

  assign ctl.flush      = 1'b0;
  assign ctl.drain_req  = 1'b0;
  assign ctl.drain_done = 1'b0;

  // LOADS
  task automatic load_context(input int run, input logic entry);
    for (int beat = 0; beat < ROT_BEATS; beat++) begin
      ld_bus.valid <= 1'b1;
      ld_bus.entry <= entry;
      ld_bus.beat  <= 5'(beat);
      ld_bus.data  <= load_mem[run*ROT_BEATS+beat];
      @(posedge clk);
    end
    ld_bus.valid <= 1'b0;
    ld_bus.data  <= 'x;
  endtask

  // REs
  int pending [$];  // RE numbers whose centers are due
  int sent;
  int dropped;

  task automatic drive_run(input int run, input int stop_after);
    for (int i = 0; i < RES_PER_RUN; i++) begin
      logic   [RE_WORD_W-1:0] word;
      re_sb_t                 sb;
      int                     gap;
      word            = re_mem[run*RES_PER_RUN+i];
      sb              = re_sb_t'({$urandom, $urandom, $urandom});
      sb.entry        = 1'(run % 2);
      sb.first_of_run = i == 0;
      sb.last_of_job  = i == RES_PER_RUN - 1 && run % 3 == 2;
      sb.modulation   = mod_e'(word[523:522]);
      sb.ports        = word[521:517];
      sb.layers       = word[516:513];
      sb.erasure      = word[512];
      re_bus.valid <= 1'b1;
      re_bus.sb    <= sb;
      re_bus.y     <= word[511:0];
      pending.push_back(run * RES_PER_RUN + i);
      sent++;
      @(posedge clk);
      re_bus.valid <= 1'b0;
      re_bus.y     <= 'x;
      if (i == stop_after) begin
        datapath_reset();
        return;
      end
      gap = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 3) : 0;
      repeat (RE_CYCLES - 1 + gap) @(posedge clk);
    end
  endtask

  // The REs still in the pipe are lost, and the next run reloads its context.
  task automatic datapath_reset();
    repeat ($urandom_range(0, ROT_LAT)) @(posedge clk);
    ctl.dp_reset <= 1'b1;
    @(posedge clk);
    ctl.dp_reset <= 1'b0;
    @(posedge clk);
    dropped += pending.size();
    pending.delete();
  endtask

  // STIMULUS
  initial begin
    done = 1'b0;
    failures = 0;
    dropped = 0;
    sent = 0;
    reset_run = runs / 2;
    ctl.dp_reset = 1'b0;
    re_bus.valid = 1'b0;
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
          // The other entry is free once the previous run's last RE has left its window.
          repeat (ROT_LAT + 1 + $urandom_range(0, 20)) @(posedge clk);
          if (run + 1 < runs) load_context(run + 1, 1'(((run + 1) % 2)));
        end
      join
    end
    repeat (ROT_LAT + 4) @(posedge clk);
    finish_test();
  end

  // CHECK
  int results;
  int mismatches;
  int extra_errors;

  always @(posedge clk) begin
    if (rst_n && ctr_bus.valid) begin
      if (pending.size() == 0) begin
        $error("tb_rot: centers without an RE");
        extra_errors++;
      end else begin
        int number;
        number = pending.pop_front();
        if (ctr_bus.center !== centers_mem[number]) begin
          mismatches++;
          if (mismatches <= 10) begin
            for (int i = 0; i < MAX_LEVELS; i++) begin
              if (ctr_bus.center[i] !== centers_mem[number][16*i+:16]) begin
                $error("tb_rot: RE %0d level %0d got %0d expected %0d", number, i,
                       $signed(ctr_bus.center[i]), $signed(centers_mem[number][16*i+:16]));
              end
            end
          end
        end
      end
      results++;
    end
  end

  task automatic finish_test();
    if (results + dropped != sent || pending.size() != 0 || sent < runs * (RES_PER_RUN - 1)) begin
      $error("tb_rot: %0d results and %0d lost for %0d REs sent", results, dropped, sent);
      failures++;
    end
    if (extra_errors != 0) begin
      $error("tb_rot: %0d results beyond the REs sent", extra_errors);
      failures++;
    end
    if (mismatches != 0) begin
      $error("tb_rot: %0d of %0d REs differ from the model", mismatches, results);
      failures++;
    end
    $display("tb_rot: %0d REs checked, %0d differ, %0d lost to the datapath reset", results,
             mismatches, dropped);
    done = 1'b1;
  endtask

endmodule
