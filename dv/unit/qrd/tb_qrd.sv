// Unit testbench of tgl_qrd against the bit-true model vectors.
module tb_qrd;

  import tgl_pkg::*;

  localparam int MAX_MATRICES = 512;
  localparam int ROWS = MAX_PORTS;
  localparam int BEATS = PREP_BEATS_QR;
  localparam int HDR_W = $bits(mat_hdr_t);
  localparam int MAT_WORD_W = HDR_W + 4 + 1 + MAX_LAYERS * 2 * DATA_W;
  localparam int PREP_WORD_W = 3 + 4 + 1 + PREP_W;
  localparam int LATENCY = 416;  // first row to the last context beat, last row updating
  localparam int LATENCY_HELD = 407;  // last row held, fewer than 16 ports
  localparam int INTERVAL = 240;
  localparam int TIMEOUT_CYCLES = 2_000_000;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // DEVICE UNDER TEST
  tgl_mat_if mat ();
  tgl_prep_if prep ();

  tgl_qrd u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .mat  (mat.sink),
      .prep (prep.source)
  );

  // ARITHMETIC BLOCKS
  logic [1:0] arith_done;
  int arith_errors[2];
  int arith_checked[2];

  tb_qrd_arith #(
      .RECIP_FI(R_FRAC),
      .RECIP_FO(RECIP_FRAC),
      .SQRT_IN_W(DATA_W + SIGMA_FRAC),
      .RANDOM_COUNT(20000)
  ) u_arith_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .done   (arith_done[0]),
      .errors (arith_errors[0]),
      .checked(arith_checked[0])
  );

  tb_qrd_arith #(
      .RECIP_FI(SIGMA2_FRAC),
      .RECIP_FO(INV_S2_FRAC),
      .SQRT_IN_W(DATA_W),
      .RANDOM_COUNT(20000)
  ) u_arith_sigma (
      .clk    (clk),
      .rst_n  (rst_n),
      .done   (arith_done[1]),
      .errors (arith_errors[1]),
      .checked(arith_checked[1])
  );

  // VECTORS
  logic [MAT_WORD_W-1:0] mat_mem[ROWS*MAX_MATRICES];
  logic [PREP_WORD_W-1:0] prep_mem[BEATS*MAX_MATRICES];
  string vectors;
  int count;
  int ready_pct;
  int gap_pct;
  int errors;

  initial begin
    errors = 0;
    if (!$value$plusargs("VECTORS=%s", vectors)) $fatal(1, "+VECTORS=<file> is missing");
    if (!$value$plusargs("COUNT=%d", count)) $fatal(1, "+COUNT=<matrices> is missing");
    if (count > MAX_MATRICES) $fatal(1, "COUNT %0d is above %0d", count, MAX_MATRICES);
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 0;
    // A two-state simulator reads a short file without a trace, so the lines are counted first.
    if (count_lines(
            {vectors, ".mat"}
        ) < ROWS * count || count_lines(
            {vectors, ".prep"}
        ) < BEATS * count)
      $fatal(1, "%s holds fewer than %0d matrices", vectors, count);
    $readmemh({vectors, ".mat"}, mat_mem, 0, ROWS * count - 1);
    $readmemh({vectors, ".prep"}, prep_mem, 0, BEATS * count - 1);
    $display("tb_qrd: %0d matrices from %s, ready %0d %%, source gaps %0d %%", count, vectors,
             ready_pct, gap_pct);
  end

  function automatic int count_lines(input string path);
    int handle;
    int lines;
    string unused_line;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    lines = 0;
    while ($fgets(unused_line, handle) > 0) lines++;
    $fclose(handle);
    return lines;
  endfunction

  // MATRIX SOURCE
  // The testbench drives and samples both streams at the falling edge. A beat seen with valid and
  // ready there is taken at the next rising edge, whatever order the simulator runs processes in.
  longint first_accept[MAX_MATRICES];
  int accepted_rows;

  initial begin
    mat.valid = 1'b0;
    mat.last = 1'b0;
    mat.row_index = '0;
    mat.hdr = '0;
    mat.row = '0;
    accepted_rows = 0;
    wait (rst_n === 1'b1 && count > 0);
    @(negedge clk);
    for (int matrix = 0; matrix < count; matrix++) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [MAT_WORD_W-1:0] word;
        while (gap_pct > 0 && $urandom_range(
            99
        ) < gap_pct) begin
          mat.valid = 1'b0;
          @(negedge clk);
        end
        word = mat_mem[matrix*ROWS+row];
        mat.valid = 1'b1;
        mat.hdr = word[MAT_WORD_W-1-:HDR_W];
        mat.row_index = word[MAX_LAYERS*2*DATA_W+1+:4];
        mat.last = word[MAX_LAYERS*2*DATA_W];
        mat.row = word[MAX_LAYERS*2*DATA_W-1:0];
        while (!mat.ready) @(negedge clk);
        if (row == 0) first_accept[matrix] = cycle;
        accepted_rows++;
        @(negedge clk);
      end
    end
    mat.valid = 1'b0;
  end

  // CONTEXT SINK
  int beats;
  int latency_max;
  int interval_min;
  int interval_max;
  longint interval_sum;
  int stall_seen;
  int latency_wrong;
  int updating_seen;

  initial begin
    beats = 0;
    latency_max = 0;
    interval_min = TIMEOUT_CYCLES;
    interval_max = 0;
    interval_sum = 0;
    stall_seen = 0;
    latency_wrong = 0;
    updating_seen = 0;
    prep.ready = 1'b0;
    wait (rst_n === 1'b1);
    forever begin
      @(negedge clk);
      prep.ready = ($urandom_range(99) < ready_pct);
      if (prep.valid && !prep.ready) stall_seen++;
      if (prep.valid && prep.ready) take_beat();
    end
  end

  task automatic take_beat();
    int matrix;
    int latency;
    int interval;
    matrix = beats / BEATS;
    if (beats >= BEATS * count) begin
      errors++;
      $error("context beat %0d after the last expected one", beats);
    end else begin
      check_beat(matrix, beats % BEATS, prep_mem[beats]);
    end
    if (prep.last) begin
      latency = int'(cycle - first_accept[matrix]);
      if (latency > latency_max) latency_max = latency;
      if (last_row_updates(matrix)) updating_seen++;
      if (latency != (last_row_updates(matrix) ? LATENCY : LATENCY_HELD)) begin
        latency_wrong++;
        if (ready_pct == 100 && gap_pct == 0)
          $error("matrix %0d left %0d cycles after its first row", matrix, latency);
      end
      if (matrix > 0) begin
        interval = int'(first_accept[matrix] - first_accept[matrix-1]);
        if (interval < interval_min) interval_min = interval;
        if (interval > interval_max) interval_max = interval;
        interval_sum += longint'(interval);
      end
    end
    beats++;
  endtask

  // Row 15 updates the state only when all 16 ports are used. A held last row leaves each cell
  // at its state read, so the context is ready earlier.
  function automatic logic last_row_updates(input int matrix);
    mat_hdr_t hdr;
    hdr = mat_mem[matrix*ROWS][MAT_WORD_W-1-:HDR_W];
    return int'(hdr.ports) == MAX_PORTS;
  endfunction

  task automatic check_beat(input int matrix, input int beat,
                            input logic [PREP_WORD_W-1:0] expected);
    logic [PREP_W-1:0] expected_data;
    mat_hdr_t expected_hdr;
    expected_data = expected[PREP_W-1:0];
    expected_hdr  = mat_mem[matrix*ROWS][MAT_WORD_W-1-:HDR_W];
    if (prep.kind !== prep_kind_e'(expected[PREP_WORD_W-1-:3]) || prep.index !== expected[PREP_W+1+:4] ||
        prep.last !== expected[PREP_W]) begin
      errors++;
      $error("matrix %0d beat %0d: kind %0d index %0d last %0d, expected %0d %0d %0d", matrix,
             beat, prep.kind, prep.index, prep.last, expected[PREP_WORD_W-1-:3],
             expected[PREP_W+1+:4], expected[PREP_W]);
    end
    if (prep.data !== expected_data) begin
      errors++;
      if (errors < 20) begin
        $error("matrix %0d beat %0d (kind %0d index %0d): data differs", matrix, beat, prep.kind,
               prep.index);
        for (int word = 0; word < PREP_W / 32; word++) begin
          if (prep.data[32*word+:32] !== expected_data[32*word+:32])
            $display(
                "  word %0d: got %08h expected %08h",
                word,
                prep.data[32*word+:32],
                expected_data[32*word+:32]
            );
        end
      end
    end
    if (prep.hdr !== expected_hdr || prep.status !== '0) begin
      errors++;
      $error("matrix %0d beat %0d: header or status differs", matrix, beat);
    end
  endtask

  // END OF TEST
  initial begin
    wait (rst_n === 1'b1 && count > 0);
    fork
      wait (beats == BEATS * count && arith_done == 2'b11);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        errors++;
        $error("timeout: %0d of %0d context beats", beats, BEATS * count);
      end
    join_any
    repeat (200) @(posedge clk);
    if (beats != BEATS * count) begin
      errors++;
      $error("%0d context beats, expected %0d", beats, BEATS * count);
    end
    errors += arith_errors[0] + arith_errors[1];
    $display("tb_qrd: %0d context beats compared, %0d reciprocal and root results checked", beats,
             arith_checked[0] + arith_checked[1]);
    $display("tb_qrd: latency max %0d cycles, interval %0d to %0d cycles, mean %0d", latency_max,
             interval_min, interval_max,
             (count > 1) ? int'(interval_sum / (longint'(count) - 1)) : 0);
    if (ready_pct == 100 && gap_pct == 0) begin
      $display("tb_qrd: expected %0d cycles of latency (%0d with a held last row), %0d of interval",
               LATENCY, LATENCY_HELD, INTERVAL);
      errors += latency_wrong;
      if (count > 1 && (interval_min != INTERVAL || interval_max != INTERVAL)) begin
        errors++;
        $error("interval %0d to %0d, expected %0d", interval_min, interval_max, INTERVAL);
      end
      if (updating_seen == 0 || updating_seen == count || count < 2) begin
        errors++;
        $error("%0d of %0d matrices had an updating last row, both kinds are needed",
               updating_seen, count);
      end
    end else begin
      $display(
          "tb_qrd: %0d stalled context cycles, timing limits not applied with backpressure or gaps",
          stall_seen);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
