// Engine, loop, final size reduction and clean-up checks of the lattice reduction unit.
module tgl_lll_check
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
#(
    parameter  int LOG_DEPTH   = 4,
    localparam int LOG_COUNT_W = $clog2(LOG_DEPTH) + 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       dp_reset,
    input logic        [ENGINES-1:0]                  log_valid,
    input logic        [ENGINES-1:0]                  log_ready,
    input logic        [ENGINES-1:0][LOG_COUNT_W-1:0] log_count,
    input logic        [ENGINES-1:0]                  reduce_we,
    input logic        [ENGINES-1:0]                  swap_we,
    input logic        [ENGINES-1:0]                  group_we,
    input logic        [  DIM_W-1:0]                  group_j,
    input logic        [ENGINES-1:0]                  final_start,
    input logic        [ENGINES-1:0]                  final_resolve,    // group made or dropped
    input logic        [ENGINES-1:0]                  final_done,
    input logic        [ENGINES-1:0][    COUNT_W-1:0] engine_n,
    input logic        [ENGINES-1:0]                  final_overflow,
    input logic                                       final_tinv_over,
    input final_mat_t  [ENGINES-1:0]                  final_r,          // final reduction's R
    input logic        [ENGINES-1:0]                  loop_resolve,     // loop stage 5 valid
    input logic        [ENGINES-1:0]                  loop_stage4,
    input logic        [ENGINES-1:0]                  loop_stage2,
    input logic        [ENGINES-1:0]                  recip_we,
    input mat_hdr_t    [ENGINES-1:0]                  engine_hdr,
    input logic        [ENGINES-1:0]                  engine_take,      // output register load
    input mat_hdr_t    [ENGINES-1:0]                  engine_held_hdr,
    input lll_status_t [ENGINES-1:0]                  engine_status,
    input logic        [ENGINES-1:0]                  loop_start,
    input logic        [ENGINES-1:0]                  loop_done,
    input logic        [ENGINES-1:0]                  clean,
    input logic        [ENGINES-1:0]                  clean_end,
    input logic        [ENGINES-1:0]                  clean_overflow,
    input logic        [ENGINES-1:0]                  size_over,        // size reduction overflows
    input logic        [ENGINES-1:0]                  swap_over,        // rotation overflows
    input logic        [ENGINES-1:0]                  swap_due,
    input logic        [ENGINES-1:0]                  swap_start,
    input logic        [ENGINES-1:0]                  lovasz_test,      // with a nonzero b
    input lword_t      [ENGINES-1:0]                  due_a,            // R[k-1][k] under test
    input word_t       [ENGINES-1:0]                  due_c,            // R[k][k]
    input lll_status_t [ENGINES-1:0]                  loop_status,
    input logic        [ENGINES-1:0][      DIM_W-1:0] swap_k,
    input word_t       [ENGINES-1:0]                  swap_cg,
    input word_t       [ENGINES-1:0]                  swap_sg,
    input rvec_t       [ENGINES-1:0]                  engine_d,
    input logic        [ENGINES-1:0][      DIM_W-1:0] reduce_k,
    input tvec_t       [ENGINES-1:0]                  reduce_t_col,
    input tvec_t       [ENGINES-1:0]                  reduce_tinv_row,
    input tmat_t       [ENGINES-1:0]                  engine_t,
    input tmat_t       [ENGINES-1:0]                  engine_tinv,
    input tmat_t                                      group_t,
    input tvec_t                                      group_tinv_row
);

  localparam int LEVELS = MAX_LEVELS;
  localparam int RECIP_LATENCY = 6;  // swap to its reciprocals, which the loop forwards a cycle early
  localparam int GROUP_CYCLES = 4;

  logic reset;
  assign reset = !rst_n || dp_reset;

  // HANDSHAKES
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assert property (@(posedge clk) disable iff (reset)
        log_valid[engine] && !log_ready[engine] |=> log_valid[engine])
    else $error("engine %0d dropped a swap waiting for the Q log", engine);

    assert property (@(posedge clk) disable iff (reset) int'(log_count[engine]) <= LOG_DEPTH)
    else $error("engine %0d holds %0d swaps in a log of %0d", engine, log_count[engine], LOG_DEPTH);

    assert property (@(posedge clk) disable iff (reset)
        log_valid[engine] && log_ready[engine] |=> log_count[engine] != '0)
    else $error("engine %0d lost a logged swap", engine);

    assert property (@(posedge clk) disable iff (reset) $onehot0(
        {reduce_we[engine], swap_we[engine], group_we[engine]}
    ))
    else $error("engine %0d has two writers of its state in one cycle", engine);

    // Issues are an even number of cycles apart, so an iteration resolves with stages 2 and 4 empty
    // and a flush never finds an iteration in stage 2.
    assert property (@(posedge clk) disable iff (reset)
        loop_resolve[engine] |-> !loop_stage4[engine] && !loop_stage2[engine])
    else $error("engine %0d resolves an iteration with stage 2 or 4 busy", engine);

    assert property (@(posedge clk) disable iff (reset)
        swap_we[engine] |-> ##RECIP_LATENCY recip_we[engine])
    else $error("engine %0d reciprocals not %0d cycles after the swap", engine, RECIP_LATENCY);

    assert property (@(posedge clk) disable iff (reset) recip_we[engine] |-> $past(
        swap_we[engine], RECIP_LATENCY
    ))
    else $error("engine %0d reciprocals without a swap %0d cycles before", engine, RECIP_LATENCY);

    // An overflowing group is dropped, and the groups below it still run, one slot after another.
    int resolved;

    always_ff @(posedge clk) begin
      if (reset || final_start[engine]) resolved <= 0;
      else if (final_resolve[engine]) resolved <= resolved + 1;
    end

    assert property (@(posedge clk) disable iff (reset) $rose(
        final_done[engine]
    ) && engine_n[engine] >= COUNT_W'(2) |-> resolved == int'(engine_n[engine]) - 1)
    else
      $error(
          "engine %0d resolved %0d final groups of %0d",
          engine,
          resolved,
          int'(engine_n[engine]) - 1
      );

    assert property (@(posedge clk) disable iff (reset || final_start[engine])
        final_resolve[engine] && resolved < int'(engine_n[engine]) - 2 |->
        ##GROUP_CYCLES final_resolve[engine])
    else $error("engine %0d final groups not %0d cycles apart", engine, GROUP_CYCLES);
  end

  // R IN THE FINAL SIZE REDUCTION
  // The final unit takes the high bits of each entry above the diagonal from the sign of the engine's
  // 18-bit word at every start, clean-up or final, and rewrites them with every group it makes. Until
  // the run ends, the engine's words may therefore change only at the write of one of its groups. Row j
  // is back in 16 bits after its group is made, and no lower group changes it, so every entry above
  // the diagonal is in 16 bits at the end of a run that made all of its groups.
  function automatic logic rows_fit(input final_mat_t r, input int first, input int last,
                                    input int n);
    for (int row = first; row <= last; row++) begin
      for (int col = row + 1; col < n; col++) begin
        if (!fits_word(WIDE_W'(r[row][col]))) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [ENGINES-1:0] run_dropped;  // a group of the current run was not made

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_final_r
    lmat_t engine_r;  // the engine's own words
    logic  in_final;

    always_comb begin
      for (int row = 0; row < LEVELS; row++) begin
        for (int col = 0; col < LEVELS; col++) begin
          engine_r[row][col] = final_r[engine][row][col][LOOP_R_W-1:0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (reset) in_final <= 1'b0;
      else if (final_start[engine]) in_final <= 1'b1;
      else if (final_done[engine]) in_final <= 1'b0;
    end

    // Checked from flops rather than as a concurrent property, whose form the coverage simulator failed
    // on every context of engine 1 while the simulator passed it.
    lmat_t engine_r_held;
    logic  hold_due;

    always_ff @(posedge clk) begin
      engine_r_held <= engine_r;
      if (reset) hold_due <= 1'b0;
      else
        hold_due <= (final_start[engine] || in_final && !final_done[engine]) && !group_we[engine];
    end

    always_ff @(posedge clk) begin
      if (!reset && hold_due && engine_r != engine_r_held) begin
        $error("engine %0d R changed in a run of the final unit without a group write", engine);
      end
    end

    assert property (@(posedge clk) disable iff (reset)
        in_final |-> !reduce_we[engine] && !swap_we[engine])
    else $error("engine %0d loop wrote its arrays in a run of the final unit", engine);

    assert property (@(posedge clk) disable iff (reset) group_we[engine] |=> rows_fit(
        final_r[engine], int'($past(group_j)), int'($past(group_j)), int'(engine_n[engine])
    ))
    else $error("engine %0d row %0d leaves 16 bits after its group", engine, $past(group_j));

    assert property (@(posedge clk) disable iff (reset)
        final_done[engine] && !in_final |-> final_overflow[engine] == run_dropped[engine])
    else $error("engine %0d final unit overflow differs from its dropped groups", engine);

    assert property (@(posedge clk) disable iff (reset) $rose(
        final_done[engine]
    ) && !run_dropped[engine] |-> rows_fit(
        final_r[engine], 0, LEVELS - 1, int'(engine_n[engine])
    ))
    else $error("engine %0d R leaves 16 bits at the end of a run that made every group", engine);
  end

  // T^-1 UPDATES
  // The multiplier of each column that an update changes is read back from its T column, and the row
  // of T^-1 that the update writes must then be the exact sum, within [-T_MAX, T_MAX]. A loop update
  // writes column k of T and row k-1 of T^-1, a group the columns above j and row j.
  function automatic tmat_t with_column(input tmat_t t, input int col, input tvec_t column);
    tmat_t result;
    result = t;
    for (int row = 0; row < LEVELS; row++) result[row][col] = column[row];
    return result;
  endfunction

  function automatic logic tinv_update_bad(input tmat_t t_old, input tmat_t tinv_old,
                                           input tmat_t t_new, input tvec_t tinv_row, input int j,
                                           input int first, input int last);
    longint mu[LEVELS];
    longint exact;
    logic found;
    logic bad;

    bad = 1'b0;
    for (int k = 0; k < LEVELS; k++) mu[k] = 0;
    for (int k = first; k < last; k++) begin
      found = 1'b0;
      for (int i = 0; i < LEVELS; i++) begin
        if (!found && t_old[i][j] != '0) begin
          mu[k] = (longint'(t_old[i][k]) - longint'(t_new[i][k])) / longint'(t_old[i][j]);
          found = 1'b1;
        end
      end
      for (int i = 0; i < LEVELS; i++) begin
        if (longint'(t_new[i][k]) != longint'(t_old[i][k]) - mu[k] * longint'(t_old[i][j]))
          bad = 1'b1;
      end
    end
    for (int m = 0; m < LEVELS; m++) begin
      exact = longint'(tinv_old[j][m]);
      for (int k = first; k < last; k++) exact += mu[k] * longint'(tinv_old[k][m]);
      if (longint'(tinv_row[m]) != exact) bad = 1'b1;
      if (exact > longint'(T_MAX) || exact < -longint'(T_MAX)) bad = 1'b1;
    end
    return bad;
  endfunction

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_tinv
    logic loop_bad;
    logic group_bad;

    always_comb begin
      loop_bad  = 1'b0;
      group_bad = 1'b0;
      if (reduce_we[engine]) begin
        loop_bad = tinv_update_bad(
          engine_t[engine],
          engine_tinv[engine],
          with_column(
            engine_t[engine], int'(reduce_k[engine]), reduce_t_col[engine]
          ),
          reduce_tinv_row[engine],
          int'(reduce_k[engine]) - 1,
          int'(reduce_k[engine]),
          int'(reduce_k[engine]) + 1
        );
      end
      if (group_we[engine]) begin
        group_bad = tinv_update_bad(
          engine_t[engine],
          engine_tinv[engine],
          group_t,
          group_tinv_row,
          int'(group_j),
          int'(group_j) + 1,
          int'(engine_n[engine])
        );
      end
    end

    assert property (@(posedge clk) disable iff (reset) reduce_we[engine] |-> !loop_bad)
    else
      $error(
          "engine %0d loop update at k = %0d is not T^-1 row %0d plus mu times row k, in range",
          engine,
          reduce_k[engine],
          int'(reduce_k[engine]) - 1
      );

    assert property (@(posedge clk) disable iff (reset) group_we[engine] |-> !group_bad)
    else
      $error(
          "engine %0d group %0d does not write T^-1 row j plus its mu times the rows below, in range",
          engine,
          group_j
      );
  end

  // The shared final size reduction commits one group at a time.
  assert property (@(posedge clk) disable iff (reset) $onehot0(group_we))
  else $error("final size reduction committed groups of both engines in one cycle");

  // CLEAN-UPS AND SWAPS
  logic [ENGINES-1:0] beat_dropped;  // flags of the context in each output register
  logic [ENGINES-1:0] beat_limit;
  logic [ENGINES-1:0] clean_rise;
  logic [ENGINES-1:0] scaled_swap;
  logic [ENGINES-1:0] d_saturates;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_clean
    tgl_lll_clean_check #(
        .ENGINE(engine)
    ) u_clean_check (
        .clk           (clk),
        .reset         (reset),
        .loop_start    (loop_start[engine]),
        .loop_done     (loop_done[engine]),
        .clean         (clean[engine]),
        .clean_end     (clean_end[engine]),
        .clean_overflow(clean_overflow[engine]),
        .size_over     (size_over[engine]),
        .swap_over     (swap_over[engine]),
        .swap_due      (swap_due[engine]),
        .swap_start    (swap_start[engine]),
        .lovasz_test   (lovasz_test[engine]),
        .due_a         (due_a[engine]),
        .due_c         (due_c[engine]),
        .swaps         (loop_status[engine].swaps),
        .cap           (engine_held_hdr[engine].swap_cap),
        .sigma2        (engine_held_hdr[engine].sigma2),
        .held_error    (engine_held_hdr[engine].error),
        .reduce_we     (reduce_we[engine]),
        .swap_we       (swap_we[engine]),
        .recip_we      (recip_we[engine]),
        .swap_k        (swap_k[engine]),
        .swap_cg       (swap_cg[engine]),
        .swap_sg       (swap_sg[engine]),
        .d             (engine_d[engine]),
        .r             (final_r[engine]),
        .final_start   (final_start[engine]),
        .final_done    (final_done[engine]),
        .final_resolve (final_resolve[engine]),
        .group_we      (group_we[engine]),
        .take          (engine_take[engine]),
        .out_error     (engine_hdr[engine].error),
        .out_overflow  (engine_status[engine].overflow),
        .run_dropped   (run_dropped[engine]),
        .beat_dropped  (beat_dropped[engine]),
        .beat_limit    (beat_limit[engine]),
        .clean_rise    (clean_rise[engine]),
        .scaled_swap   (scaled_swap[engine]),
        .d_saturates   (d_saturates[engine])
    );
  end

  // COVERAGE
  cover property (@(posedge clk) disable iff (reset) |clean_rise);
  cover property (@(posedge clk) disable iff (reset) |(clean_end & clean_overflow));
  cover property (@(posedge clk) disable iff (reset) |scaled_swap);
  cover property (@(posedge clk) disable iff (reset) |d_saturates);
  cover property (@(posedge clk) disable iff (reset) final_tinv_over && |final_resolve);

endmodule

bind tgl_lll tgl_lll_check u_lll_check (
    .clk(clk),
    .rst_n(rst_n),
    .dp_reset(ctl.dp_reset),
    .log_valid({g_engine[1].u_engine.log_valid, g_engine[0].u_engine.log_valid}),
    .log_ready({g_engine[1].u_engine.log_ready, g_engine[0].u_engine.log_ready}),
    .log_count({g_engine[1].u_engine.u_qrot.count, g_engine[0].u_engine.u_qrot.count}),
    .reduce_we({g_engine[1].u_engine.u_core.reduce_we, g_engine[0].u_engine.u_core.reduce_we}),
    .swap_we({g_engine[1].u_engine.u_core.swap_we, g_engine[0].u_engine.u_core.swap_we}),
    .group_we({g_engine[1].u_engine.group_we, g_engine[0].u_engine.group_we}),
    .group_j(group_j),
    .final_start({g_engine[1].u_engine.final_start, g_engine[0].u_engine.final_start}),
    .final_resolve({u_final.g_control[1].resolve, u_final.g_control[0].resolve}),
    .final_done({g_engine[1].u_engine.final_done, g_engine[0].u_engine.final_done}),
    .engine_n({g_engine[1].u_engine.n, g_engine[0].u_engine.n}),
    .final_overflow(final_overflow),
    .final_tinv_over(u_final.tinv_over),
    .final_r(u_final.r_full),
    .loop_resolve({
      g_engine[1].u_engine.u_core.u_loop.s5_valid, g_engine[0].u_engine.u_core.u_loop.s5_valid
    }),
    .loop_stage4({
      g_engine[1].u_engine.u_core.u_loop.s4_valid, g_engine[0].u_engine.u_core.u_loop.s4_valid
    }),
    .loop_stage2({
      g_engine[1].u_engine.u_core.u_loop.s2_valid, g_engine[0].u_engine.u_core.u_loop.s2_valid
    }),
    .recip_we({g_engine[1].u_engine.u_core.recip_we, g_engine[0].u_engine.u_core.recip_we}),
    .engine_hdr({out_hdr[1], out_hdr[0]}),
    .engine_take({g_engine[1].u_engine.unload_take, g_engine[0].u_engine.unload_take}),
    .engine_held_hdr({g_engine[1].u_engine.hdr, g_engine[0].u_engine.hdr}),
    .engine_status({out_status[1], out_status[0]}),
    .loop_start({g_engine[1].u_engine.loop_start, g_engine[0].u_engine.loop_start}),
    .loop_done({g_engine[1].u_engine.loop_done, g_engine[0].u_engine.loop_done}),
    .clean({g_engine[1].u_engine.clean, g_engine[0].u_engine.clean}),
    .clean_end({g_engine[1].u_engine.clean_end, g_engine[0].u_engine.clean_end}),
    .clean_overflow({g_engine[1].u_engine.clean_overflow, g_engine[0].u_engine.clean_overflow}),
    .size_over({
      g_engine[1].u_engine.u_core.u_loop.size_over, g_engine[0].u_engine.u_core.u_loop.size_over
    }),
    .swap_over({
      g_engine[1].u_engine.u_core.u_loop.swap_abort, g_engine[0].u_engine.u_core.u_loop.swap_abort
    }),
    .swap_due({
      g_engine[1].u_engine.u_core.u_loop.swap_due, g_engine[0].u_engine.u_core.u_loop.swap_due
    }),
    .swap_start({
      g_engine[1].u_engine.u_core.u_loop.swap_start, g_engine[0].u_engine.u_core.u_loop.swap_start
    }),
    .lovasz_test({
      g_engine[1].u_engine.u_core.u_loop.s5_valid && !g_engine[1].u_engine.u_core.u_loop.size_over &&
          g_engine[1].u_engine.u_core.u_loop.s5_b3 != '0,
      g_engine[0].u_engine.u_core.u_loop.s5_valid && !g_engine[0].u_engine.u_core.u_loop.size_over &&
          g_engine[0].u_engine.u_core.u_loop.s5_b3 != '0
    }),
    .due_a({
      g_engine[1].u_engine.u_core.u_loop.s5_r_col[g_engine[1].u_engine.u_core.u_loop.s5_k-1'b1],
      g_engine[0].u_engine.u_core.u_loop.s5_r_col[g_engine[0].u_engine.u_core.u_loop.s5_k-1'b1]
    }),
    .due_c({g_engine[1].u_engine.u_core.u_loop.s5_c, g_engine[0].u_engine.u_core.u_loop.s5_c}),
    .loop_status({g_engine[1].u_engine.loop_status, g_engine[0].u_engine.loop_status}),
    .swap_k({g_engine[1].u_engine.u_core.swap_k, g_engine[0].u_engine.u_core.swap_k}),
    .swap_cg({g_engine[1].u_engine.log_cg, g_engine[0].u_engine.log_cg}),
    .swap_sg({g_engine[1].u_engine.log_sg, g_engine[0].u_engine.log_sg}),
    .engine_d({g_engine[1].u_engine.u_core.d, g_engine[0].u_engine.u_core.d}),
    .reduce_k({g_engine[1].u_engine.u_core.reduce_k, g_engine[0].u_engine.u_core.reduce_k}),
    .reduce_t_col({
      g_engine[1].u_engine.u_core.reduce_t_col, g_engine[0].u_engine.u_core.reduce_t_col
    }),
    .reduce_tinv_row({
      g_engine[1].u_engine.u_core.reduce_tinv_row, g_engine[0].u_engine.u_core.reduce_tinv_row
    }),
    .engine_t(engine_t),
    .engine_tinv(engine_tinv),
    .group_t(group_t),
    .group_tinv_row(group_tinv_row)
);
