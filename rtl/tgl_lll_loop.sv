// Speculative reduction loop of one engine with its swap pipeline and clean-up hand-over.
module tgl_lll_loop
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic                      clk,
    input  logic                      reset,
    input  logic                      start,
    input  logic        [COUNT_W-1:0] n,
    input  logic        [  CAP_W-1:0] cap,
    input  lmat_t                     r,
    input  tmat_t                     t,
    input  tmat_t                     tinv,
    input  recip_vec_t                recip,
    input  rvec_t                     d,
    output logic                      done,
    output lll_status_t               status,
    output logic                      clean,            // arrays handed to a clean-up
    input  logic                      clean_end,
    input  logic                      clean_overflow,   // with clean_end, a group was not made
    output logic                      mark_error,       // a swap saturated d
    output logic                      reduce_we,
    output logic        [  DIM_W-1:0] reduce_k,
    output lvec_t                     reduce_r_col,     // rows above k
    output tvec_t                     reduce_t_col,
    output tvec_t                     reduce_tinv_row,  // row k-1
    output logic                      swap_we,
    output logic        [  DIM_W-1:0] swap_k,
    output lvec_t                     swap_r_left,      // new column k-1 above row k-1
    output lvec_t                     swap_r_right,     // new column k above row k-1
    output lvec_t                     swap_r_upper,     // new row k-1
    output lvec_t                     swap_r_lower,     // new row k
    output tvec_t                     swap_t_left,
    output tvec_t                     swap_t_right,
    output tvec_t                     swap_tinv_upper,
    output tvec_t                     swap_tinv_lower,
    output word_t                     swap_d_upper,
    output word_t                     swap_d_lower,
    output logic                      recip_we,
    output logic        [  DIM_W-1:0] recip_k,          // writes k-1 and k
    output logic        [RECIP_W-1:0] recip_upper,
    output logic        [RECIP_W-1:0] recip_lower,
    output logic                      log_valid,
    input  logic                      log_ready,
    output logic        [  DIM_W-1:0] log_k,
    output word_t                     log_cg,
    output word_t                     log_sg
);

  localparam int PROD_W = DATA_W + LOOP_R_W;  // cg or sg times an R entry
  localparam int RECIP_LATENCY = 6;  // of tgl_nr_recip, asserted in the checker
  localparam int CLEANUP_SHIFT = $clog2(CLEANUP_SWAPS);
  localparam int CLEANUP_W = CAP_W - CLEANUP_SHIFT + 1;

  typedef enum logic [2:0] {
    LOOP_IDLE  = 3'd0,
    LOOP_RUN   = 3'd1,
    LOOP_SWAP  = 3'd2,
    LOOP_CLEAN = 3'd3,
    LOOP_DONE  = 3'd4
  } loop_state_e;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [SQUARE_W+1:0] square3_t;  // 3 b^2

  typedef struct packed {
    logic signed [PROD_W-1:0] cg_x;
    logic signed [PROD_W-1:0] sg_y;
    logic signed [PROD_W-1:0] sg_x;
    logic signed [PROD_W-1:0] cg_y;
  } products_t;

  loop_state_e state;
  logic flush;
  logic issue;
  logic [COUNT_W-1:0] next_k;
  logic [DIM_W-1:0] issue_k;
  logic issued;
  logic [DIM-1:0] recip_ready;
  logic [DIM-1:0] recip_soon;  // arrives in the next cycle
  logic [DIM-1:0] recip_usable;
  logic [CLEANUP_W-1:0] cleanups;  // clean-ups left to the context
  logic [CLEANUP_W-1:0] cleanup_budget;

  // ISSUE
  // A new k is issued every other cycle on the guess that the iteration ahead keeps its pair.
  assign issue_k = DIM_W'(next_k);
  assign recip_usable = recip_ready | recip_soon;
  assign issue = state == LOOP_RUN && !issued && next_k < n && recip_usable[issue_k-1'b1] && !flush;

  logic s1_valid;
  logic [DIM_W-1:0] s1_k;
  lword_t s1_a;
  word_t s1_b;
  word_t s1_c;
  logic [RECIP_W-1:0] s1_recip;
  logic s1_recip_late;  // taken from the upper reciprocal unit in this stage
  logic [RECIP_W-1:0] s1_recip_used;

  always_ff @(posedge clk) begin
    if (reset || flush) s1_valid <= 1'b0;
    else s1_valid <= issue;
  end

  // The diagonal is held in 16 bits, so b and c take the low bits of their words.
  always_ff @(posedge clk) begin
    if (issue) begin
      s1_k          <= issue_k;
      s1_a          <= r[issue_k-1'b1][issue_k];
      s1_b          <= r[issue_k-1'b1][issue_k-1'b1][DATA_W-1:0];
      s1_c          <= r[issue_k][issue_k][DATA_W-1:0];
      s1_recip      <= recip[issue_k-1'b1];
      s1_recip_late <= !recip_ready[issue_k-1'b1];
    end
  end

  // The new reciprocal of row k-1 is forwarded in the cycle it arrives, which saves the iteration at k
  // two cycles. The one of row k is needed no earlier than it is written.
  assign s1_recip_used = s1_recip_late ? recip_upper : s1_recip;

  // MU PRODUCTS AND SQUARES
  logic s2_valid;
  logic [DIM_W-1:0] s2_k;
  loop_product_t s2_product;
  square_t s2_b2;
  square_t s2_c2;
  logic s2_b_zero;
  logic s2_a_zero;
  word_t s2_a;  // low bits, for R[k-1][k] after its reduction
  word_t s2_b;
  word_t s2_c;

  always_ff @(posedge clk) begin
    if (reset || flush) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_k       <= s1_k;
    s2_product <= loop_mu_product(s1_a, s1_recip_used);
    s2_b2      <= square_t'(s1_b * s1_b);
    s2_c2      <= square_t'(s1_c * s1_c);
    s2_b_zero  <= s1_b == '0;
    s2_a_zero  <= s1_a == '0;
    s2_a       <= s1_a[DATA_W-1:0];
    s2_b       <= s1_b;
    s2_c       <= s1_c;
  end

  // MU AND OPERAND READ
  logic signed [WIDE_W-1:0] mu_wide;
  logic mu_zero;
  logic forward;
  lvec_t col_j;
  lvec_t col_k;
  tvec_t t_j;
  tvec_t t_k;

  logic s4_valid;
  logic [DIM_W-1:0] s4_k;
  rsum_t s4_r_new[DIM];
  tsum_t s4_t_new[DIM];
  tsum_t s4_tinv_new[DIM];

  // The previous iteration writes its column two cycles from now, so it is taken from its pipeline.
  always_comb begin
    mu_wide = loop_mu_round(s2_product);
    mu_zero = s2_b_zero || mu_wide == '0;
    forward = s4_valid && s4_k == s2_k - 1'b1;
    for (int row = 0; row < DIM; row++) begin
      col_j[row] = forward ? s4_r_new[row][LOOP_R_W-1:0] : r[row][s2_k-1'b1];
      col_k[row] = r[row][s2_k];
      t_j[row]   = forward ? s4_t_new[row][T_W-1:0] : t[row][s2_k-1'b1];
      t_k[row]   = t[row][s2_k];
    end
  end

  // Each pair of rows takes its products from a copy of mu of its own, because mu alone would drive
  // 48 multipliers. Synthesis would join the equal copies, so they are kept.
  localparam int MU_COPIES = DIM / 2;
  localparam int MU_COPY_ROWS = DIM / MU_COPIES;

  logic s3_valid;
  logic [DIM_W-1:0] s3_k;
  mu_t s3_mu;
  (* keep *) mu_t [MU_COPIES-1:0] s3_mu_rows;
  logic s3_mu_zero;
  logic s3_mu_over;
  logic s3_singular;
  square3_t s3_b3;
  square_t s3_c2;
  word_t s3_a;
  word_t s3_b;
  word_t s3_c;
  lvec_t s3_col_j;
  lvec_t s3_col_k;
  tvec_t s3_t_j;
  tvec_t s3_t_k;
  tvec_t s3_tinv_j;
  tvec_t s3_tinv_k;

  always_ff @(posedge clk) begin
    if (reset || flush) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_k        <= s2_k;
    s3_mu       <= mu_zero ? '0 : mu_wide[MU_W-1:0];
    s3_mu_rows  <= {MU_COPIES{mu_zero ? '0 : mu_wide[MU_W-1:0]}};
    s3_mu_zero  <= mu_zero;
    s3_mu_over  <= mu_overflows(mu_wide);
    s3_singular <= s2_b_zero && !s2_a_zero;
    s3_b3       <= square3_t'(s2_b2) + (square3_t'(s2_b2) << 1);
    s3_c2       <= s2_c2;
    s3_a        <= s2_a;
    s3_b        <= s2_b;
    s3_c        <= s2_c;
    s3_col_j    <= col_j;
    s3_col_k    <= col_k;
    s3_t_j      <= t_j;
    s3_t_k      <= t_k;
    s3_tinv_j   <= tinv[s2_k-1'b1];
    s3_tinv_k   <= tinv[s2_k];
  end

  // SIZE REDUCTION
  logic s4_mu_zero;
  logic s4_mu_over;
  logic s4_singular;
  square3_t s4_b3;
  square_t s4_c2;
  word_t s4_c;
  word_t s4_a_new;  // low bits of the reduced R[k-1][k]

  always_ff @(posedge clk) begin
    if (reset || flush) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    s4_k        <= s3_k;
    s4_mu_zero  <= s3_mu_zero;
    s4_mu_over  <= s3_mu_over;
    s4_singular <= s3_singular;
    s4_b3       <= s3_b3;
    s4_c2       <= s3_c2;
    s4_c        <= s3_c;
    s4_a_new    <= s3_a - s3_mu * s3_b;
    for (int row = 0; row < DIM; row++) begin
      s4_r_new[row]    <= rsum_t'(s3_col_k[row]) - s3_mu_rows[row/MU_COPY_ROWS] * s3_col_j[row];
      s4_t_new[row]    <= tsum_t'(s3_t_k[row]) - s3_mu_rows[row/MU_COPY_ROWS] * s3_t_j[row];
      s4_tinv_new[row] <= tsum_t'(s3_tinv_j[row]) + s3_mu_rows[row/MU_COPY_ROWS] * s3_tinv_k[row];
    end
  end

  // RANGE CHECKS
  // A reduced R[k-1][k] lies within 16 bits whenever b is not 0 and nothing overflows, and a swap is
  // never due when b is 0, so the Lovasz test and the swap take its low 16 bits.
  word_t a_new;
  logic  range_over;

  always_comb begin
    a_new = s4_a_new;
    range_over = s4_mu_over;
    for (int row = 0; row < DIM; row++) begin
      if (row < int'(s4_k) && !fits_loop(WIDE_W'(s4_r_new[row]))) range_over = 1'b1;
      if (!fits_tint(WIDE_W'(s4_t_new[row])) || !fits_tint(WIDE_W'(s4_tinv_new[row])))
        range_over = 1'b1;
    end
  end

  logic s5_valid;
  logic [DIM_W-1:0] s5_k;
  logic s5_mu_zero;
  logic s5_range_over;
  logic s5_singular;
  logic s5_pair_zero;  // a = c = 0
  word_t s5_a;
  word_t s5_c;
  square_t s5_a2;
  square_t s5_c2;
  square3_t s5_b3;
  lvec_t s5_r_col;
  tvec_t s5_t_col;
  tvec_t s5_tinv_row;

  always_ff @(posedge clk) begin
    if (reset || flush) s5_valid <= 1'b0;
    else s5_valid <= s4_valid;
  end

  always_ff @(posedge clk) begin
    s5_k          <= s4_k;
    s5_mu_zero    <= s4_mu_zero;
    s5_range_over <= range_over;
    s5_singular   <= s4_singular;
    s5_pair_zero  <= a_new == '0 && s4_c == '0;
    s5_a          <= a_new;
    s5_c          <= s4_c;
    s5_a2         <= square_t'(a_new * a_new);
    s5_c2         <= s4_c2;
    s5_b3         <= s4_b3;
    for (int row = 0; row < DIM; row++) begin
      s5_r_col[row]    <= s4_r_new[row][LOOP_R_W-1:0];
      s5_t_col[row]    <= s4_t_new[row][T_W-1:0];
      s5_tinv_row[row] <= s4_tinv_new[row][T_W-1:0];
    end
  end

  // LOVASZ TEST AND OUTCOME
  logic size_over;
  logic [RHO2_W-1:0] rho2;
  logic rho2_small;
  logic swap_due;
  logic cap_stop;
  logic pair_stop;
  logic swap_start;
  logic finish;

  always_comb begin
    size_over = s5_valid && !s5_mu_zero && s5_range_over;
    rho2 = RHO2_W'(s5_a2) + RHO2_W'(s5_c2);
    rho2_small = rho2 < RHO2_W'(RHO2_MIN);
    swap_due = s5_valid && !size_over && (SQUARE_W + 2)'(s5_b3) > {rho2, 2'b00};
    cap_stop = swap_due && status.swaps == cap;
    pair_stop = swap_due && !cap_stop && s5_pair_zero;
    swap_start = swap_due && !cap_stop && !s5_pair_zero;
    finish = s5_valid && !size_over && !swap_due && COUNT_W'(s5_k) == n - 1'b1;
  end

  assign flush = size_over || swap_due;

  assign reduce_we = s5_valid && !size_over && !s5_mu_zero;
  assign reduce_k = s5_k;
  assign reduce_r_col = s5_r_col;
  assign reduce_t_col = s5_t_col;
  assign reduce_tinv_row = s5_tinv_row;

  // LOOP STATE
  // A size reduction or a swap that would leave a word's range hands the arrays to a clean-up while
  // the context has one left, and the pass at the same k runs again after it.
  logic swap_fire;
  logic swap_abort;
  logic swap_d_saturates;

  assign cleanup_budget = cap == '0 ? CLEANUP_W'(1) :
      CLEANUP_W'((cap - 1'b1) >> CLEANUP_SHIFT) + 1'b1;

  always_ff @(posedge clk) begin
    if (reset) begin
      state       <= LOOP_IDLE;
      next_k      <= '0;
      issued      <= 1'b0;
      status      <= '0;
      mark_error  <= 1'b0;
      cleanups    <= '0;
      recip_ready <= '1;
    end else if (start) begin
      state       <= n >= COUNT_W'(2) ? LOOP_RUN : LOOP_DONE;
      next_k      <= COUNT_W'(1);
      issued      <= 1'b0;
      status      <= '0;
      mark_error  <= 1'b0;
      cleanups    <= cleanup_budget;
      recip_ready <= '1;
    end else begin
      issued <= issue;
      if (issue) next_k <= next_k + 1'b1;
      if (cap_stop) status.cap_reached <= 1'b1;
      if (pair_stop || (s5_valid && s5_singular)) status.degenerate <= 1'b1;
      if (swap_fire) begin
        status.swaps <= status.swaps + 1'b1;
        next_k <= (swap_k == DIM_W'(1)) ? COUNT_W'(1) : COUNT_W'(swap_k - 1'b1);
        recip_ready[swap_k-1'b1] <= 1'b0;
        recip_ready[swap_k] <= 1'b0;
      end
      if (swap_fire && swap_d_saturates) begin
        status.overflow <= 1'b1;
        mark_error <= 1'b1;
      end
      if (recip_we) begin
        recip_ready[recip_k-1'b1] <= 1'b1;
        recip_ready[recip_k] <= 1'b1;
      end
      case (state)
        LOOP_RUN: begin
          if (size_over && cleanups != '0) begin
            state    <= LOOP_CLEAN;
            next_k   <= COUNT_W'(s5_k);
            cleanups <= cleanups - 1'b1;
          end else if (size_over) begin
            state <= LOOP_DONE;
            status.overflow <= 1'b1;
          end else if (cap_stop || pair_stop || finish) begin
            state <= LOOP_DONE;
          end else if (swap_start) begin
            state <= LOOP_SWAP;
          end
        end
        LOOP_SWAP: begin
          if (swap_fire) begin
            state <= LOOP_RUN;
          end else if (swap_abort && cleanups != '0) begin
            state    <= LOOP_CLEAN;
            next_k   <= COUNT_W'(swap_k);
            cleanups <= cleanups - 1'b1;
          end else if (swap_abort) begin
            state <= LOOP_DONE;
            status.overflow <= 1'b1;
          end
        end
        LOOP_CLEAN: begin
          if (clean_end && clean_overflow) begin
            state <= LOOP_DONE;
            status.overflow <= 1'b1;
          end else if (clean_end) begin
            state <= LOOP_RUN;
          end
        end
        default: ;
      endcase
    end
  end

  // The final size reduction and a clean-up read every reciprocal, so both wait until they are current.
  // A clean-up writes the arrays while clean is high, and the loop is idle until clean_end.
  assign done  = state == LOOP_DONE && &recip_ready;
  assign clean = state == LOOP_CLEAN && &recip_ready;

  // INVERSE SQUARE ROOT
  // Below RHO2_MIN the unit takes rho2 times 2^10, so a and c are taken times 2^5.
  word_t swap_a;
  word_t swap_c;
  logic w_valid;
  logic [INVSQRT_W-1:0] w;

  always_ff @(posedge clk) begin
    if (swap_start) begin
      swap_k <= s5_k;
      swap_a <= rho2_small ? s5_a <<< (RHO2_SCALE / 2) : s5_a;
      swap_c <= rho2_small ? s5_c <<< (RHO2_SCALE / 2) : s5_c;
    end
  end

  tgl_invsqrt u_invsqrt (
      .clk      (clk),
      .reset    (reset),
      .in_valid (swap_start),
      .in_value (rho2),
      .out_valid(w_valid),
      .out_value(w)
  );

  // GIVENS PAIR
  logic g1_valid;
  mu_product_t g1_cg;
  mu_product_t g1_sg;
  logic x0_valid;
  word_t cg;
  word_t sg;

  always_ff @(posedge clk) begin
    if (reset) begin
      g1_valid <= 1'b0;
      x0_valid <= 1'b0;
    end else begin
      g1_valid <= w_valid;
      x0_valid <= g1_valid;
    end
  end

  always_ff @(posedge clk) begin
    g1_cg <= mu_product(swap_a, w);
    g1_sg <= mu_product(swap_c, w);
    if (g1_valid) begin
      cg <= givens_pair_round((WIDE_W'(g1_cg.high) <<< RECIP_HALF_W) + WIDE_W'(g1_cg.low));
      sg <= givens_pair_round((WIDE_W'(g1_sg.high) <<< RECIP_HALF_W) + WIDE_W'(g1_sg.low));
    end
  end

  // ROTATION PRODUCTS
  // Columns k-1 and k are exchanged on the way into the multipliers.
  logic x1_valid;
  products_t x1_products[DIM];
  products_t x1_d_products;
  lvec_t x_row;
  lvec_t y_row;
  word_t x_d;
  word_t y_d;

  // R is still during a swap, so its two rows are read while the Givens pair is rounded.
  always_ff @(posedge clk) begin
    if (g1_valid) begin
      for (int col = 0; col < DIM; col++) begin
        x_row[col] <= r[swap_k-1'b1][col];
        y_row[col] <= r[swap_k][col];
      end
      x_row[swap_k-1'b1] <= r[swap_k-1'b1][swap_k];
      y_row[swap_k-1'b1] <= r[swap_k][swap_k];
      x_row[swap_k] <= r[swap_k-1'b1][swap_k-1'b1];
      y_row[swap_k] <= r[swap_k][swap_k-1'b1];
      x_d <= d[swap_k-1'b1];
      y_d <= d[swap_k];
    end
  end

  always_ff @(posedge clk) begin
    if (reset) x1_valid <= 1'b0;
    else x1_valid <= x0_valid;
  end

  always_ff @(posedge clk) begin
    if (x0_valid) begin
      for (int col = 0; col < DIM; col++) begin
        x1_products[col].cg_x <= cg * x_row[col];
        x1_products[col].sg_y <= sg * y_row[col];
        x1_products[col].sg_x <= sg * x_row[col];
        x1_products[col].cg_y <= cg * y_row[col];
        swap_r_left[col] <= r[col][swap_k];
        swap_r_right[col] <= r[col][swap_k-1'b1];
        swap_t_left[col] <= t[col][swap_k];
        swap_t_right[col] <= t[col][swap_k-1'b1];
      end
      x1_d_products.cg_x <= cg * x_d;
      x1_d_products.sg_y <= sg * y_d;
      x1_d_products.sg_x <= sg * x_d;
      x1_d_products.cg_y <= cg * y_d;
      swap_tinv_upper <= tinv[swap_k];
      swap_tinv_lower <= tinv[swap_k-1'b1];
      log_cg <= cg;
      log_sg <= sg;
    end
  end

  // ROTATED ROWS
  // The rows are registered with their range flags, because a swap that leaves a range must not be
  // made and the flag cannot reach every state register in the rounding cycle. R keeps 18 bits and
  // the new diagonal 16. A saturated d does not stop the swap.
  logic signed [WIDE_W-1:0] upper_wide[DIM];
  logic signed [WIDE_W-1:0] lower_wide[DIM];
  logic signed [WIDE_W-1:0] d_upper_wide;
  logic signed [WIDE_W-1:0] d_lower_wide;
  logic rotation_over;
  logic d_saturates;

  always_comb begin
    rotation_over = 1'b0;
    for (int col = 0; col < DIM; col++) begin
      upper_wide[col] =
          givens_scale(WIDE_W'(x1_products[col].cg_x) + WIDE_W'(x1_products[col].sg_y));
      lower_wide[col] =
          givens_scale(WIDE_W'(x1_products[col].sg_x) - WIDE_W'(x1_products[col].cg_y));
      if (col >= int'(swap_k) - 1 && col < int'(n)) begin
        if (!fits_loop(upper_wide[col]) || !fits_loop(lower_wide[col])) rotation_over = 1'b1;
      end
      if (col == int'(swap_k) - 1 && !fits_word(upper_wide[col])) rotation_over = 1'b1;
      if (col == int'(swap_k) && !fits_word(lower_wide[col])) rotation_over = 1'b1;
    end
    d_upper_wide = givens_scale(WIDE_W'(x1_d_products.cg_x) + WIDE_W'(x1_d_products.sg_y));
    d_lower_wide = givens_scale(WIDE_W'(x1_d_products.sg_x) - WIDE_W'(x1_d_products.cg_y));
    d_saturates  = !fits_word(d_upper_wide) || !fits_word(d_lower_wide);
  end

  logic x2_valid;
  logic x2_over;

  always_ff @(posedge clk) begin
    if (reset) x2_valid <= 1'b0;
    else if (x1_valid) x2_valid <= 1'b1;
    else if (swap_fire || swap_abort) x2_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (x1_valid) begin
      x2_over <= rotation_over;
      swap_d_saturates <= d_saturates;
      for (int col = 0; col < DIM; col++) begin
        swap_r_upper[col] <= upper_wide[col][LOOP_R_W-1:0];
        swap_r_lower[col] <= lower_wide[col][LOOP_R_W-1:0];
      end
      swap_r_lower[swap_k-1'b1] <= '0;
      swap_d_upper <= sat_word(d_upper_wide);
      swap_d_lower <= sat_word(d_lower_wide);
    end
  end

  assign log_valid = x2_valid && !x2_over;
  assign log_k = swap_k;
  assign swap_fire = log_valid && log_ready;
  assign swap_abort = x2_valid && x2_over;
  assign swap_we = swap_fire;

  // NEW RECIPROCALS
  logic recip_upper_valid;
  logic recip_lower_valid;

  always_ff @(posedge clk) begin
    if (swap_fire) recip_k <= swap_k;
  end

  tgl_nr_recip #(
      .IN_W(DATA_W),
      .FI  (R_FRAC),
      .FO  (RECIP_FRAC),
      .WO  (RECIP_W)
  ) u_recip_upper (
      .clk      (clk),
      .rst_n    (!reset),
      .in_valid (swap_fire),
      .in_value (swap_r_upper[swap_k-1'b1][DATA_W-1:0]),
      .out_valid(recip_upper_valid),
      .out_value(recip_upper)
  );

  tgl_nr_recip #(
      .IN_W(DATA_W),
      .FI  (R_FRAC),
      .FO  (RECIP_FRAC),
      .WO  (RECIP_W)
  ) u_recip_lower (
      .clk      (clk),
      .rst_n    (!reset),
      .in_valid (swap_fire),
      .in_value (swap_r_lower[swap_k][DATA_W-1:0]),
      .out_valid(recip_lower_valid),
      .out_value(recip_lower)
  );

  assign recip_we = recip_upper_valid && recip_lower_valid;

  logic [RECIP_LATENCY-2:0] recip_pending;  // swaps on their way through the units

  always_ff @(posedge clk) begin
    if (reset || start) recip_pending <= '0;
    else recip_pending <= {recip_pending[RECIP_LATENCY-3:0], swap_fire};
  end

  always_comb begin
    recip_soon = '0;
    if (recip_pending[RECIP_LATENCY-2]) recip_soon[recip_k-1'b1] = 1'b1;
  end

endmodule
