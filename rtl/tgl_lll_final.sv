// Final size reduction shared by the engines, one column group of an engine every four cycles.
module tgl_lll_final
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  reset,
    input  logic       [ENGINES-1:0]              start,
    input  logic       [ENGINES-1:0][COUNT_W-1:0] n,
    input  lmat_t      [ENGINES-1:0]              r,
    input  tmat_t      [ENGINES-1:0]              t,
    input  tmat_t      [ENGINES-1:0]              tinv,
    input  recip_vec_t [ENGINES-1:0]              recip,
    output logic       [ENGINES-1:0]              done,
    output logic       [ENGINES-1:0]              overflow,
    output logic       [ENGINES-1:0]              degenerate,
    output logic       [ENGINES-1:0]              group_we,
    output logic       [  DIM_W-1:0]              group_j,
    output lmat_t                                 group_r,        // rows up to j, columns above j
    output tmat_t                                 group_t,        // columns above j
    output tvec_t                                 group_tinv_row  // row j
);

  localparam int GROUP_CYCLES = 4;
  localparam int GAP_W = $clog2(GROUP_CYCLES);
  localparam int PHASE_W = GAP_W - ENGINE_W;  // cycles of a slot past its first
  localparam int TACC_W = 2 * T_W + DIM_W + 1;
  localparam int HALF = DIM / 2;  // columns of T and T^-1 in each update cycle

  // Factors that both miss these widths give |mu R| >= 2^20 or |mu T| >= 2^16, an overflow anyway.
  localparam int R_NARROW_W = FINAL_R_W / 2 + 1;
  localparam int T_NARROW_W = T_W / 2 + 1;
  localparam int R_DIFF_W = FINAL_R_W + R_NARROW_W + 1;
  localparam int T_DIFF_W = T_W + T_NARROW_W + 1;

  // Groups of two engines issue at least two cycles apart, because the update stage takes two cycles
  // for T and T^-1 and the commit stage still reads its registers.
  localparam bit SLOTS_FIT = GROUP_CYCLES == 1 << GAP_W && ENGINES == 1 << ENGINE_W &&
      2 * ENGINES <= GROUP_CYCLES && 2 * HALF == DIM;

  localparam bit NARROW_EXACT = MU_W <= T_W && MU_W <= FINAL_R_W &&
      2 * (R_NARROW_W - 1) >= FINAL_R_W && 2 * (T_NARROW_W - 1) >= T_W;

  if (!SLOTS_FIT) begin : g_slot_error
    $error("tgl_lll_final: %0d engines do not share %0d group cycles", ENGINES, GROUP_CYCLES);
  end

  if (!NARROW_EXACT) begin : g_narrow_error
    $error("tgl_lll_final: narrow factors of %0d and %0d bits", R_NARROW_W, T_NARROW_W);
  end

  typedef enum logic [1:0] {
    FINAL_IDLE = 2'd0,
    FINAL_RUN  = 2'd1,
    FINAL_DONE = 2'd2
  } final_state_e;

  typedef logic signed [TACC_W-1:0] tacc_t;
  typedef logic signed [R_DIFF_W-1:0] r_diff_t;
  typedef logic signed [T_DIFF_W-1:0] t_diff_t;

  function automatic logic fits_signed(input logic signed [WIDE_W-1:0] value, input int width);
    logic signed [WIDE_W-1:0] limit;
    limit = WIDE_W'(1) <<< (width - 1);
    return value >= -limit && value < limit;
  endfunction

  // Narrow factor from mu when it fits
  function automatic r_diff_t r_update(input final_word_t entry, input final_word_t pivot,
                                       input mu_t mu, input logic mu_fits);
    final_word_t wide;
    logic signed [R_NARROW_W-1:0] narrow;
    wide   = mu_fits ? pivot : final_word_t'(mu);
    narrow = mu_fits ? mu[R_NARROW_W-1:0] : pivot[R_NARROW_W-1:0];
    return r_diff_t'(entry) - r_diff_t'(wide) * r_diff_t'(narrow);
  endfunction

  function automatic t_diff_t t_update(input tint_t entry, input tint_t pivot, input mu_t mu,
                                       input logic mu_fits);
    tint_t wide;
    logic signed [T_NARROW_W-1:0] narrow;
    wide   = mu_fits ? pivot : tint_t'(mu);
    narrow = mu_fits ? mu[T_NARROW_W-1:0] : pivot[T_NARROW_W-1:0];
    return t_diff_t'(entry) - t_diff_t'(wide) * t_diff_t'(narrow);
  endfunction

  final_state_e state[ENGINES];
  logic [DIM_W-1:0] next_j[ENGINES];
  logic [ENGINES-1:0] all_issued;
  logic [GAP_W-1:0] gap[ENGINES];
  logic [GAP_W-1:0] slot;
  logic [ENGINE_W-1:0] issue_engine;
  logic slot_start;
  logic [ENGINES-1:0] issue;
  logic issue_any;
  logic group_over;
  logic skip;
  final_mat_t [ENGINES-1:0] r_full;  // engine's R with the high bits kept here

  // GROUP ISSUE
  // Each engine owns every fourth cycle at its own offset, so two groups never issue together and
  // every stage holds one group.
  logic f4_valid;
  logic [ENGINE_W-1:0] f4_engine;
  logic [DIM_W-1:0] f4_j;

  always_ff @(posedge clk) begin
    if (reset) slot <= '0;
    else slot <= slot + 1'b1;
  end

  assign issue_engine = slot[GAP_W-1-:ENGINE_W];
  assign slot_start   = slot[PHASE_W-1:0] == '0;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      issue[engine] = state[engine] == FINAL_RUN && !all_issued[engine] && gap[engine] == '0 &&
          slot_start && issue_engine == ENGINE_W'(engine);
    end
    issue_any = |issue;
  end

  // The group ahead commits a cycle late, so row j is taken from its new values when it is in flight.
  // The row as it stands is kept beside it, because the group ahead may still overflow and leave the
  // row unchanged.
  final_word_t f4_r_new[DIM][DIM];
  final_vec_t row_j;
  final_vec_t row_kept;
  logic [DIM_W-1:0] issue_j;

  always_comb begin
    issue_j  = next_j[issue_engine];
    row_kept = r_full[issue_engine][issue_j];
    for (int col = 0; col < DIM; col++) begin
      if (f4_valid && f4_engine == issue_engine && col > int'(issue_j)) begin
        row_j[col] = f4_r_new[issue_j][col];
      end else begin
        row_j[col] = row_kept[col];
      end
    end
  end

  logic f1_valid;
  logic [ENGINE_W-1:0] f1_engine;
  logic [DIM_W-1:0] f1_j;
  final_vec_t f1_row;
  final_vec_t f1_row_kept;  // row j without the group ahead
  logic [RECIP_W-1:0] f1_recip;
  logic f1_b_zero;

  always_ff @(posedge clk) begin
    if (reset) f1_valid <= 1'b0;
    else f1_valid <= issue_any;
  end

  always_ff @(posedge clk) begin
    if (issue_any) begin
      f1_engine   <= issue_engine;
      f1_j        <= issue_j;
      f1_row      <= row_j;
      f1_row_kept <= row_kept;
      f1_recip    <= recip[issue_engine][issue_j];
      f1_b_zero   <= row_j[issue_j] == '0;
    end
  end

  // MU PRODUCTS
  // Both rows are multiplied and rounded, and the overflow of the group ahead, known in this stage,
  // picks one at the end of the next. Dropping and issuing the group again would cost the engine a
  // slot per overflow.
  logic f2_valid;
  logic [ENGINE_W-1:0] f2_engine;
  logic [DIM_W-1:0] f2_j;
  final_product_t f2_product[DIM];
  final_product_t f2_product_kept[DIM];
  logic f2_b_zero;
  logic f2_singular;
  logic f2_singular_kept;
  logic f2_ahead_over;

  always_ff @(posedge clk) begin
    if (reset) f2_valid <= 1'b0;
    else f2_valid <= f1_valid;
  end

  always_ff @(posedge clk) begin
    f2_engine        <= f1_engine;
    f2_j             <= f1_j;
    f2_b_zero        <= f1_b_zero;
    f2_ahead_over    <= skip && f1_engine == f4_engine;
    f2_singular      <= 1'b0;
    f2_singular_kept <= 1'b0;
    for (int col = 0; col < DIM; col++) begin
      if (col > int'(f1_j) && col < int'(n[f1_engine])) begin
        if (f1_row[col] != '0) f2_singular <= f1_b_zero;
        if (f1_row_kept[col] != '0) f2_singular_kept <= f1_b_zero;
      end
    end
    for (int col = 0; col < DIM; col++) begin
      f2_product[col]      <= final_mu_product(f1_row[col], f1_recip);
      f2_product_kept[col] <= final_mu_product(f1_row_kept[col], f1_recip);
    end
  end

  // MU AND OPERAND READ
  // The choice between the two rows is made after rounding, because its select fans out to every
  // column and would otherwise sit in front of the adders.
  logic signed [WIDE_W-1:0] mu_wide[DIM];
  logic signed [WIDE_W-1:0] mu_wide_kept[DIM];
  mu_t mu[DIM];
  logic [DIM-1:0] active;
  logic mu_over;
  logic mu_over_kept;

  always_comb begin
    mu_over = 1'b0;
    mu_over_kept = 1'b0;
    for (int col = 0; col < DIM; col++) begin
      mu_wide[col] = final_mu_round(f2_product[col]);
      mu_wide_kept[col] = final_mu_round(f2_product_kept[col]);
      active[col] = col > int'(f2_j) && col < int'(n[f2_engine]) && !f2_b_zero;
      if (active[col] && mu_overflows(mu_wide[col])) mu_over = 1'b1;
      if (active[col] && mu_overflows(mu_wide_kept[col])) mu_over_kept = 1'b1;
      if (!active[col]) mu[col] = '0;
      else if (f2_ahead_over) mu[col] = mu_wide_kept[col][MU_W-1:0];
      else mu[col] = mu_wide[col][MU_W-1:0];
    end
  end

  logic f3_valid;
  logic [ENGINE_W-1:0] f3_engine;
  logic [DIM_W-1:0] f3_j;
  mu_t f3_mu[DIM];
  logic [DIM-1:0] f3_mu_fits_r;  // mu is the narrow factor of its R products
  logic [DIM-1:0] f3_mu_fits_t;  // and of its T products
  logic [DIM-1:0] f3_in_n;
  logic f3_mu_over;
  logic f3_singular;
  final_vec_t f3_col_r;
  tvec_t f3_col_t;
  tvec_t f3_tinv_j;

  always_ff @(posedge clk) begin
    if (reset) f3_valid <= 1'b0;
    else f3_valid <= f2_valid;
  end

  // The update stage reads these in both cycles of its group.
  always_ff @(posedge clk) begin
    if (f2_valid) begin
      f3_engine <= f2_engine;
      f3_j <= f2_j;
      f3_singular <= f2_ahead_over ? f2_singular_kept : f2_singular;
      f3_mu_over <= f2_ahead_over ? mu_over_kept : mu_over;
      for (int col = 0; col < DIM; col++) begin
        f3_mu[col] <= mu[col];
        f3_mu_fits_r[col] <= fits_signed(WIDE_W'(mu[col]), R_NARROW_W);
        f3_mu_fits_t[col] <= fits_signed(WIDE_W'(mu[col]), T_NARROW_W);
        f3_in_n[col] <= col < int'(n[f2_engine]);
      end
      for (int row = 0; row < DIM; row++) begin
        f3_col_r[row] <= r_full[f2_engine][row][f2_j];
        f3_col_t[row] <= t[f2_engine][row][f2_j];
      end
      f3_tinv_j <= tinv[f2_engine][f2_j];
    end
  end

  // GROUP UPDATE
  final_mat_t r_now;
  r_diff_t r_diff[DIM][DIM];
  logic [DIM-1:0][DIM-1:0] r_fits;
  logic mu_big_r;
  logic mu_big_t;
  logic pivot_big_r;
  logic pivot_big_t;

  assign r_now = r_full[f3_engine];

  // Wide factor pairs
  always_comb begin
    mu_big_r = 1'b0;
    mu_big_t = 1'b0;
    pivot_big_r = 1'b0;
    pivot_big_t = 1'b0;
    for (int col = 0; col < DIM; col++) begin
      if (!f3_mu_fits_r[col]) mu_big_r = 1'b1;
      if (!f3_mu_fits_t[col]) mu_big_t = 1'b1;
    end
    for (int row = 0; row < DIM; row++) begin
      if (row <= int'(f3_j) && !fits_signed(WIDE_W'(f3_col_r[row]), R_NARROW_W)) pivot_big_r = 1'b1;
      if (!fits_signed(WIDE_W'(f3_col_t[row]), T_NARROW_W)) pivot_big_t = 1'b1;
    end
  end

  // Rows above j keep 20 bits, and row j must be back in 16 once the group is made. The rows below
  // j are not checked, because a dropped group can leave them wider than 16 bits.
  always_comb begin
    for (int row = 0; row < DIM; row++) begin
      for (int col = 0; col < DIM; col++) begin
        r_diff[row][col] = '0;
        r_fits[row][col] = 1'b1;
        if (row < col) begin
          r_diff[row][col] =
              r_update(r_now[row][col], f3_col_r[row], f3_mu[col], f3_mu_fits_r[col]);
          if (row < int'(f3_j)) r_fits[row][col] = fits_final(WIDE_W'(r_diff[row][col]));
          else if (row == int'(f3_j) && f3_in_n[col])
            r_fits[row][col] = fits_word(WIDE_W'(r_diff[row][col]));
        end
      end
    end
  end

  // T AND TINV IN TWO HALVES
  // Groups issue at least two cycles apart and the update stage holds its group for both, so T and
  // the T^-1 row take their low columns in the first cycle and their high columns in the second. R
  // cannot wait, because the next group's bypass reads it a cycle after the first. The operand
  // selects and the T multipliers of each cycle are registered a cycle ahead, so that no select
  // sits in front of the products.
  logic [ENGINES-1:0][1:0] pick;  // operand read by [engine][half]
  logic second;
  mu_t half_mu[HALF];
  logic [HALF-1:0] half_mu_fits;
  tint_t half_t[DIM][HALF];
  tint_t half_tinv[DIM][HALF];
  tint_t half_tinv_j[HALF];
  t_diff_t t_diff[DIM][HALF];
  logic [DIM-1:0][HALF-1:0] t_fits;
  tacc_t tinv_sum[HALF];

  assign second = f4_valid;

  // Operand selects
  always_ff @(posedge clk) begin
    if (reset) begin
      pick <= '0;
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        pick[engine][0] <= f2_valid && f2_engine == ENGINE_W'(engine);
        pick[engine][1] <= !f2_valid && f3_engine == ENGINE_W'(engine);
      end
    end
  end

  // T multipliers
  always_ff @(posedge clk) begin
    for (int col = 0; col < HALF; col++) begin
      if (f2_valid) begin
        half_mu[col] <= mu[col];
        half_mu_fits[col] <= fits_signed(WIDE_W'(mu[col]), T_NARROW_W);
      end else if (f3_valid) begin
        half_mu[col] <= f3_mu[col+HALF];
        half_mu_fits[col] <= f3_mu_fits_t[col+HALF];
      end
    end
  end

  // Columns of this cycle
  always_comb begin
    for (int col = 0; col < HALF; col++) begin
      half_tinv_j[col] = second ? f3_tinv_j[col+HALF] : f3_tinv_j[col];
      for (int row = 0; row < DIM; row++) begin
        half_t[row][col] = '0;
        half_tinv[row][col] = '0;
        for (int engine = 0; engine < ENGINES; engine++) begin
          half_t[row][col] |= {T_W{pick[engine][0]}} & t[engine][row][col];
          half_t[row][col] |= {T_W{pick[engine][1]}} & t[engine][row][col+HALF];
          half_tinv[row][col] |= {T_W{pick[engine][0]}} & tinv[engine][row][col];
          half_tinv[row][col] |= {T_W{pick[engine][1]}} & tinv[engine][row][col+HALF];
        end
      end
    end
  end

  // Half updates
  always_comb begin
    for (int row = 0; row < DIM; row++) begin
      for (int col = 0; col < HALF; col++) begin
        t_diff[row][col] =
            t_update(half_t[row][col], f3_col_t[row], half_mu[col], half_mu_fits[col]);
        t_fits[row][col] = fits_tint(WIDE_W'(t_diff[row][col]));
      end
    end
    // T^-1 products stay whole, because the row sum can cancel them.
    for (int col = 0; col < HALF; col++) begin
      tinv_sum[col] = tacc_t'(half_tinv_j[col]);
      for (int row = 0; row < DIM; row++) begin
        tinv_sum[col] += tacc_t'(f3_mu[row]) * tacc_t'(half_tinv[row][col]);
      end
    end
  end

  logic f4_mu_over;
  logic f4_big_pair;
  logic f4_singular;
  logic [DIM-1:0][DIM-1:0] f4_r_fits;
  logic [DIM-1:0][HALF-1:0] f4_t_fits;  // low columns
  tint_t f4_t_new[DIM][DIM];
  tacc_t f4_tinv_sum[DIM];

  always_ff @(posedge clk) begin
    if (reset) f4_valid <= 1'b0;
    else f4_valid <= f3_valid;
  end

  // R is upper triangular, so only entries above the diagonal are updated and kept.
  always_ff @(posedge clk) begin
    if (f3_valid) begin
      f4_engine <= f3_engine;
      f4_j <= f3_j;
      f4_mu_over <= f3_mu_over;
      f4_big_pair <= (mu_big_r && pivot_big_r) || (mu_big_t && pivot_big_t);
      f4_singular <= f3_singular;
      f4_r_fits <= r_fits;
      f4_t_fits <= t_fits;
      for (int row = 0; row < DIM; row++) begin
        for (int col = 0; col < DIM; col++) begin
          f4_r_new[row][col] <= r_diff[row][col][FINAL_R_W-1:0];
        end
      end
    end
  end

  // Low then high columns
  always_ff @(posedge clk) begin
    for (int col = 0; col < HALF; col++) begin
      if (f3_valid) begin
        f4_tinv_sum[col] <= tinv_sum[col];
        for (int row = 0; row < DIM; row++) f4_t_new[row][col] <= t_diff[row][col][T_W-1:0];
      end
      if (second) begin
        f4_tinv_sum[col+HALF] <= tinv_sum[col];
        for (int row = 0; row < DIM; row++) f4_t_new[row][col+HALF] <= t_diff[row][col][T_W-1:0];
      end
    end
  end

  // RANGE CHECK
  // The high columns of T are checked in the commit cycle, a cycle after their update.
  logic f5_valid;
  logic f5_range_over;
  logic [DIM-1:0][HALF-1:0] f5_t_fits;  // high columns

  always_ff @(posedge clk) begin
    if (reset) f5_valid <= 1'b0;
    else f5_valid <= f4_valid;
  end

  always_ff @(posedge clk) begin
    f5_range_over <= f4_mu_over || f4_big_pair || !(&f4_r_fits) || !(&f4_t_fits);
    if (second) f5_t_fits <= t_fits;
  end

  // COMMIT
  // The update registers still hold the group, because the next one reaches them two cycles later.
  // The T^-1 row is complete only now, so its range test sits in front of group_over.
  logic tinv_over;

  always_comb begin
    tinv_over = 1'b0;
    for (int col = 0; col < DIM; col++) begin
      if (!fits_tint(WIDE_W'(f4_tinv_sum[col]))) tinv_over = 1'b1;
      group_tinv_row[col] = f4_tinv_sum[col][T_W-1:0];
    end
    for (int row = 0; row < DIM; row++) begin
      for (int col = 0; col < DIM; col++) begin
        group_r[row][col] = row < col ? f4_r_new[row][col][LOOP_R_W-1:0] : '0;
        group_t[row][col] = f4_t_new[row][col];
      end
    end
  end

  assign group_over = f5_range_over || !(&f5_t_fits) || tinv_over;
  assign skip = f5_valid && group_over;
  assign group_j = f4_j;

  // HIGH BITS OF R
  // The engines hold the low 18 bits of R. Bits 19 and 18 of every entry above the diagonal are kept
  // here, taken from the sign of the engine's word at each start and written with every group. A
  // clean-up starts the unit again within the same context, so nothing here outlives a start.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_high
    for (genvar row = 0; row < DIM; row++) begin : g_row
      for (genvar col = 0; col < DIM; col++) begin : g_col
        if (row < col) begin : g_upper
          logic [HIGH_W-1:0] high;

          always_ff @(posedge clk) begin
            if (start[engine]) begin
              high <= {HIGH_W{r[engine][row][col][LOOP_R_W-1]}};
            end else if (group_we[engine] && row <= int'(group_j) && col > int'(group_j) &&
                         col < int'(n[engine])) begin
              high <= f4_r_new[row][col][FINAL_R_W-1:LOOP_R_W];
            end
          end

          assign r_full[engine][row][col] = {high, r[engine][row][col]};
        end else begin : g_lower
          assign r_full[engine][row][col] = final_word_t'(r[engine][row][col]);
        end
      end
    end
  end

  // CONTROL
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_control
    logic resolve;

    assign resolve = f5_valid && f4_engine == ENGINE_W'(engine);
    assign group_we[engine] = resolve && !group_over;
    assign done[engine] = state[engine] == FINAL_DONE;

    always_ff @(posedge clk) begin
      if (reset) begin
        state[engine]      <= FINAL_IDLE;
        next_j[engine]     <= '0;
        all_issued[engine] <= 1'b0;
        gap[engine]        <= '0;
        overflow[engine]   <= 1'b0;
        degenerate[engine] <= 1'b0;
      end else if (start[engine]) begin
        state[engine]      <= n[engine] >= COUNT_W'(2) ? FINAL_RUN : FINAL_DONE;
        next_j[engine]     <= DIM_W'(n[engine] - COUNT_W'(2));
        all_issued[engine] <= 1'b0;
        gap[engine]        <= '0;
        overflow[engine]   <= 1'b0;
        degenerate[engine] <= 1'b0;
      end else begin
        if (issue[engine]) begin
          next_j[engine] <= next_j[engine] - 1'b1;
          all_issued[engine] <= next_j[engine] == '0;
          gap[engine] <= GAP_W'(GROUP_CYCLES - 1);
        end else if (gap[engine] != '0) begin
          gap[engine] <= gap[engine] - 1'b1;
        end
        if (resolve && f4_singular) degenerate[engine] <= 1'b1;
        if (resolve && group_over) overflow[engine] <= 1'b1;
        if (resolve && f4_j == '0) state[engine] <= FINAL_DONE;
      end
    end
  end

endmodule
