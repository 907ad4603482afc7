// Clean-up, swap and error mark checks of one reduction engine, instantiated by tgl_lll_check.
module tgl_lll_clean_check
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
#(
    parameter int ENGINE = 0
) (
    input  logic                    clk,
    input  logic                    reset,
    input  logic                    loop_start,
    input  logic                    loop_done,
    input  logic                    clean,
    input  logic                    clean_end,
    input  logic                    clean_overflow,
    input  logic                    size_over,       // size reduction overflows
    input  logic                    swap_over,       // rotation overflows
    input  logic                    swap_due,
    input  logic                    swap_start,
    input  logic                    lovasz_test,     // with a nonzero b
    input  lword_t                  due_a,           // R[k-1][k] under test
    input  word_t                   due_c,           // R[k][k]
    input  logic       [ CAP_W-1:0] swaps,
    input  logic       [ CAP_W-1:0] cap,
    input  logic       [DATA_W-1:0] sigma2,
    input  logic                    held_error,      // of the matrix
    input  logic                    reduce_we,
    input  logic                    swap_we,
    input  logic                    recip_we,
    input  logic       [ DIM_W-1:0] swap_k,
    input  word_t                   swap_cg,
    input  word_t                   swap_sg,
    input  rvec_t                   d,
    input  final_mat_t              r,
    input  logic                    final_start,
    input  logic                    final_done,
    input  logic                    final_resolve,
    input  logic                    group_we,
    input  logic                    take,            // output register load
    input  logic                    out_error,
    input  logic                    out_overflow,
    output logic                    run_dropped,     // a group of the current run was not made
    output logic                    beat_dropped,    // flags of the context in the output register
    output logic                    beat_limit,
    output logic                    clean_rise,
    output logic                    scaled_swap,     // made with rho2 below RHO2_MIN
    output logic                    d_saturates
);

  localparam int CLEANUP_CAP_STEP = 16;

  // max(1, ceil(cap / 16)) clean-ups a context
  function automatic logic cleanup_left(input int used, input int swap_cap);
    return used == 0 || CLEANUP_CAP_STEP * used < swap_cap;
  endfunction

  function automatic word_t sat_check(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(32767)) return word_t'(16'sh7fff);
    if (value < -WIDE_W'(32768)) return word_t'(16'sh8000);
    return value[DATA_W-1:0];
  endfunction

  // CONTEXT STATE
  // A word limit of the loop, a size reduction or a rotation that overflows, starts a clean-up while
  // the context has one left and ends the loop otherwise. A clean-up that drops a group also ends it.
  logic limit_hit;
  logic clean_held;
  logic clean_due;  // word limit with a clean-up left, not yet answered
  logic clean_started;  // the clean-up's run of the final unit has begun
  logic limit_end;  // word limit with no clean-up left
  logic loop_ended;  // by limit_end or by a clean-up that dropped a group
  logic context_dropped;  // in a clean-up or in the final size reduction
  logic d_saturated;
  logic swap_pending;  // started and neither made nor overflowed
  logic swap_small;  // rho2 of the pending swap below RHO2_MIN
  logic due_small;
  logic due_zero;
  int cleanups;
  int recips_due;
  longint due_rho2;
  logic signed [WIDE_W-1:0] d_upper;
  logic signed [WIDE_W-1:0] d_lower;

  assign limit_hit = size_over || swap_over;
  assign clean_rise = clean && !clean_held;
  assign due_rho2 = longint'(due_a) * longint'(due_a) + longint'(due_c) * longint'(due_c);
  assign due_small = due_rho2 < longint'(RHO2_MIN);
  assign due_zero = due_a == '0 && due_c == '0;
  assign scaled_swap = swap_we && swap_small;

  always_ff @(posedge clk) begin
    if (reset) clean_held <= 1'b0;
    else clean_held <= clean;
  end

  always_ff @(posedge clk) begin
    if (reset || final_start) run_dropped <= 1'b0;
    else if (final_resolve && !group_we) run_dropped <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (reset || loop_start) begin
      cleanups        <= 0;
      recips_due      <= 0;
      clean_due       <= 1'b0;
      clean_started   <= 1'b0;
      limit_end       <= 1'b0;
      loop_ended      <= 1'b0;
      context_dropped <= 1'b0;
      d_saturated     <= 1'b0;
      swap_pending    <= 1'b0;
      swap_small      <= 1'b0;
    end else begin
      if (limit_hit && cleanup_left(cleanups, int'(cap))) clean_due <= 1'b1;
      if (limit_hit && !cleanup_left(cleanups, int'(cap))) begin
        limit_end  <= 1'b1;
        loop_ended <= 1'b1;
      end
      if (clean_rise) begin
        cleanups  <= cleanups + 1;
        clean_due <= 1'b0;
      end
      if (clean && final_start) clean_started <= 1'b1;
      if (clean_end) clean_started <= 1'b0;
      if (clean_end && clean_overflow) loop_ended <= 1'b1;
      if (final_resolve && !group_we) context_dropped <= 1'b1;
      if (d_saturates) d_saturated <= 1'b1;
      if (swap_start) begin
        swap_pending <= 1'b1;
        swap_small   <= due_small;
      end else if (swap_we || swap_over) begin
        swap_pending <= 1'b0;
      end
      recips_due <= recips_due + int'(swap_we) - int'(recip_we);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_dropped <= context_dropped;
      beat_limit   <= context_dropped || limit_end;
    end
  end

  // CLEAN-UPS
  assert property (@(posedge clk) disable iff (reset) clean_rise |-> clean_due || limit_hit)
  else $error("engine %0d started a clean-up without a word limit of the loop", ENGINE);

  assert property (@(posedge clk) disable iff (reset) clean_rise |-> cleanup_left(
      cleanups, int'(cap)
  ))
  else $error("engine %0d started clean-up %0d at a cap of %0d", ENGINE, cleanups + 1, cap);

  assert property (@(posedge clk) disable iff (reset)
      clean_due && !clean |-> !reduce_we && !swap_we && !loop_done)
  else $error("engine %0d loop went on past a word limit without its clean-up", ENGINE);

  assert property (@(posedge clk) disable iff (reset)
      loop_ended |-> !reduce_we && !swap_we && !clean_rise)
  else $error("engine %0d loop went on after a word limit or a clean-up ended it", ENGINE);

  assert property (@(posedge clk) disable iff (reset) clean |-> !reduce_we && !swap_we && !recip_we)
  else $error("engine %0d loop wrote its arrays during a clean-up", ENGINE);

  // The final unit reads every reciprocal, so none may be on its way at a start.
  assert property (@(posedge clk) disable iff (reset)
      final_start |-> recips_due == 0 && !swap_pending)
  else $error("engine %0d final unit started with a swap or its reciprocals outstanding", ENGINE);

  assert property (@(posedge clk) disable iff (reset)
      clean_end |-> clean && clean_started && final_done)
  else $error("engine %0d clean-up ended before its run of the final unit", ENGINE);

  assert property (@(posedge clk) disable iff (reset)
      clean && clean_started && final_done && !clean_end |=> clean_end)
  else $error("engine %0d clean-up did not end in the cycle after the final unit was done", ENGINE);

  assert property (@(posedge clk) disable iff (reset) clean_end |-> clean_overflow == run_dropped)
  else $error("engine %0d clean-up overflow differs from its dropped groups", ENGINE);

  assert property (@(posedge clk) disable iff (reset) clean_end |=> !clean)
  else $error("engine %0d held clean after the clean-up ended", ENGINE);

  // SWAPS
  // The test and the rotation take the low 16 bits of a, which hold its value when b is not 0. The
  // ranges are tested on the bits above bit 14, because the coverage simulator got a signed range wrong.
  assert property (@(posedge clk) disable iff (reset)
      lovasz_test |-> due_a[LOOP_R_W-1:DATA_W-1] == '0 || due_a[LOOP_R_W-1:DATA_W-1] == '1)
  else $error("engine %0d Lovasz test with a = %0d outside 16 bits", ENGINE, due_a);

  assert property (@(posedge clk) disable iff (reset)
      swap_due && due_small && !due_zero && swaps != cap |-> swap_start)
  else $error("engine %0d did not start a due swap with rho2 %0d", ENGINE, due_rho2);

  assert property (@(posedge clk) disable iff (reset) swap_due && due_zero |-> !swap_start)
  else $error("engine %0d started a swap with a = c = 0", ENGINE);

  assert property (@(posedge clk) disable iff (reset) swap_due && due_zero |-> sigma2 == '0)
  else $error("engine %0d due swap with a = c = 0 at sigma^2 %0d", ENGINE, sigma2);

  assert property (@(posedge clk) disable iff (reset) swap_start |-> !swap_pending)
  else $error("engine %0d started a swap with another outstanding", ENGINE);

  assert property (@(posedge clk) disable iff (reset) swap_we || swap_over |-> swap_pending)
  else $error("engine %0d made or refused a swap it had not started", ENGINE);

  assert property (@(posedge clk) disable iff (reset) loop_done || clean_rise |-> !swap_pending)
  else $error("engine %0d left a started swap neither made nor refused", ENGINE);

  // ROTATED D AND DIAGONAL
  // d is rotated here from the Givens pair that the swap logs for Q, to find its saturation.
  logic [DIM_W-1:0] upper_k;
  logic swap_made;
  logic [DIM_W-1:0] made_k;
  word_t made_d_upper;
  word_t made_d_lower;

  assign upper_k = swap_k - 1'b1;

  always_comb begin
    d_upper = givens_scale(
        WIDE_W'(swap_cg) * WIDE_W'(d[upper_k]) + WIDE_W'(swap_sg) * WIDE_W'(d[swap_k]));
    d_lower = givens_scale(
        WIDE_W'(swap_sg) * WIDE_W'(d[upper_k]) - WIDE_W'(swap_cg) * WIDE_W'(d[swap_k]));
    d_saturates = swap_we && (!fits_word(d_upper) || !fits_word(d_lower));
  end

  always_ff @(posedge clk) begin
    if (reset) swap_made <= 1'b0;
    else swap_made <= swap_we;
    made_k       <= swap_k;
    made_d_upper <= sat_check(d_upper);
    made_d_lower <= sat_check(d_lower);
  end

  assert property (@(posedge clk) disable iff (reset)
      swap_made |-> d[made_k-1'b1] == made_d_upper && d[made_k] == made_d_lower)
  else $error("engine %0d d after the swap at k = %0d is not its rotation", ENGINE, made_k);

  assert property (@(posedge clk) disable iff (reset)
      swap_made |-> r[made_k-1'b1][made_k-1'b1][LOOP_R_W-1:DATA_W-1] == '0 &&
      r[made_k][made_k][LOOP_R_W-1:DATA_W-1] == '0)
  else $error("engine %0d diagonal after the swap at k = %0d leaves [0, 32767]", ENGINE, made_k);

  // ERROR MARK AND OVERFLOW
  // A group dropped in a clean-up or in the final size reduction, or a saturated d, marks the context
  // in error. OVERFLOW adds a loop that ended on a word limit.
  assert property (@(posedge clk) disable iff (reset) take |=> out_error == $past(
      held_error || context_dropped || d_saturated
  ))
  else $error("engine %0d header error bit is not that of the matrix, the groups and d", ENGINE);

  assert property (@(posedge clk) disable iff (reset) take |=> out_overflow == $past(
      context_dropped || d_saturated || limit_end
  ))
  else $error("engine %0d OVERFLOW is not that of the groups, d and the word limits", ENGINE);

endmodule
