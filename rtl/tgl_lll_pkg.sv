// Private types and arithmetic helpers of the lattice reduction unit.
package tgl_lll_pkg;
  import tgl_pkg::*;

  // SIZES
  localparam int ENGINES = 2;
  localparam int ENGINE_W = $clog2(ENGINES);
  localparam int DIM = MAX_LEVELS;
  localparam int DIM_W = $clog2(DIM);
  localparam int COUNT_W = DIM_W + 1;  // holds n = DIM
  localparam int Q_COLS = 2 * MAX_PORTS;
  localparam int Q_CHUNK_COLS = 8;  // Q columns rotated per cycle
  localparam int Q_CHUNKS = Q_COLS / Q_CHUNK_COLS;
  localparam int Q_CHUNK_W = $clog2(Q_CHUNKS);
  localparam int WIDE_W = 48;  // carrier for range checks and saturation

  // FORMATS
  localparam int MU_W = 16;
  localparam int RECIP_HALF_W = RECIP_W / 2;  // reciprocal split for two narrow products
  localparam int MU_SHIFT = R_FRAC + RECIP_FRAC;  // mu = rnd(R x recip, 24)
  localparam int SQUARE_W = 2 * DATA_W;
  localparam int TSUM_W = 2 * T_W + 1;  // T - mu T
  localparam int LOOP_R_W = 18;  // R in the engines' arrays and the loop
  localparam int FINAL_R_W = 20;  // R above the diagonal during the final size reduction
  localparam int HIGH_W = FINAL_R_W - LOOP_R_W;  // bits of those entries above the engine's word
  localparam int FINAL_SUM_W = FINAL_R_W + MU_W + 1;
  localparam int RSUM_W = LOOP_R_W + MU_W + 1;  // R - mu R in the loop

  typedef logic signed [DATA_W-1:0] word_t;
  typedef logic signed [LOOP_R_W-1:0] lword_t;
  typedef lword_t [DIM-1:0] lvec_t;
  typedef lvec_t [DIM-1:0] lmat_t;  // [row][column]
  typedef logic signed [T_W-1:0] tint_t;
  typedef logic signed [MU_W-1:0] mu_t;
  typedef word_t [DIM-1:0] rvec_t;
  typedef tint_t [DIM-1:0] tvec_t;
  typedef tvec_t [DIM-1:0] tmat_t;  // [row][column]
  typedef logic [DIM-1:0][RECIP_W-1:0] recip_vec_t;
  typedef word_t [Q_COLS-1:0] qrow_t;
  typedef logic signed [RSUM_W-1:0] rsum_t;
  typedef logic signed [TSUM_W-1:0] tsum_t;
  typedef logic signed [FINAL_R_W-1:0] final_word_t;
  typedef final_word_t [DIM-1:0] final_vec_t;
  typedef final_vec_t [DIM-1:0] final_mat_t;  // [row][column]
  typedef logic signed [FINAL_SUM_W-1:0] final_sum_t;

  // R x recip in two halves, which are summed with the rounding constant a stage later.
  typedef struct packed {
    logic signed [DATA_W+RECIP_HALF_W:0] low;
    logic signed [DATA_W+RECIP_HALF_W:0] high;
  } mu_product_t;

  function automatic mu_product_t mu_product(input word_t value, input logic [RECIP_W-1:0] recip);
    mu_product_t product;
    product.low  = value * $signed({1'b0, recip[RECIP_HALF_W-1:0]});
    product.high = value * $signed({1'b0, recip[RECIP_W-1:RECIP_HALF_W]});
    return product;
  endfunction

  // The same product of an 18-bit entry of the loop
  typedef struct packed {
    logic signed [LOOP_R_W+RECIP_HALF_W:0] low;
    logic signed [LOOP_R_W+RECIP_HALF_W:0] high;
  } loop_product_t;

  function automatic loop_product_t loop_mu_product(input lword_t value,
                                                    input logic [RECIP_W-1:0] recip);
    loop_product_t product;
    product.low  = value * $signed({1'b0, recip[RECIP_HALF_W-1:0]});
    product.high = value * $signed({1'b0, recip[RECIP_W-1:RECIP_HALF_W]});
    return product;
  endfunction

  function automatic logic signed [WIDE_W-1:0] loop_mu_round(input loop_product_t product);
    logic signed [WIDE_W-1:0] sum;
    sum = (WIDE_W'(product.high) <<< RECIP_HALF_W) + WIDE_W'(product.low) +
        (WIDE_W'(1) <<< (MU_SHIFT - 1));
    return sum >>> MU_SHIFT;
  endfunction

  // The same product of a 20-bit entry of the final size reduction
  typedef struct packed {
    logic signed [FINAL_R_W+RECIP_HALF_W:0] low;
    logic signed [FINAL_R_W+RECIP_HALF_W:0] high;
  } final_product_t;

  function automatic final_product_t final_mu_product(input final_word_t value,
                                                      input logic [RECIP_W-1:0] recip);
    final_product_t product;
    product.low  = value * $signed({1'b0, recip[RECIP_HALF_W-1:0]});
    product.high = value * $signed({1'b0, recip[RECIP_W-1:RECIP_HALF_W]});
    return product;
  endfunction

  function automatic logic signed [WIDE_W-1:0] final_mu_round(input final_product_t product);
    logic signed [WIDE_W-1:0] sum;
    sum = (WIDE_W'(product.high) <<< RECIP_HALF_W) + WIDE_W'(product.low) +
        (WIDE_W'(1) <<< (MU_SHIFT - 1));
    return sum >>> MU_SHIFT;
  endfunction

  function automatic logic mu_overflows(input logic signed [WIDE_W-1:0] mu);
    return mu > WIDE_W'(MU_MAX) || mu < -WIDE_W'(MU_MAX);
  endfunction

  // RANGES
  function automatic logic fits_word(input logic signed [WIDE_W-1:0] value);
    return value <= WIDE_W'(32767) && value >= -WIDE_W'(32768);
  endfunction

  function automatic logic fits_loop(input logic signed [WIDE_W-1:0] value);
    return value <= WIDE_W'((1 << (LOOP_R_W - 1)) - 1) && value >= -WIDE_W'(1 << (LOOP_R_W - 1));
  endfunction

  function automatic logic fits_final(input logic signed [WIDE_W-1:0] value);
    return value <= WIDE_W'((1 << (FINAL_R_W - 1)) - 1) && value >= -WIDE_W'(1 << (FINAL_R_W - 1));
  endfunction

  function automatic logic fits_tint(input logic signed [WIDE_W-1:0] value);
    return value <= WIDE_W'(T_MAX) && value >= -WIDE_W'(T_MAX);
  endfunction

  function automatic word_t sat_word(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'(32767)) return word_t'(16'sh7fff);
    if (value < -WIDE_W'(32768)) return word_t'(16'sh8000);
    return value[DATA_W-1:0];
  endfunction

  // rnd(value, 14) of a Givens product sum, before saturation
  function automatic logic signed [WIDE_W-1:0] givens_scale(input logic signed [WIDE_W-1:0] value);
    return (value + (WIDE_W'(1) <<< (GIVENS_FRAC - 1))) >>> GIVENS_FRAC;
  endfunction

  function automatic word_t givens_round(input logic signed [WIDE_W-1:0] value);
    return sat_word(givens_scale(value));
  endfunction

  // A rounded cg or sg is held to 1.0, so a rotated diagonal never grows past its old value.
  function automatic word_t givens_pair_round(input logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] scaled;
    scaled = givens_scale(value);
    if (scaled > WIDE_W'(1 << GIVENS_FRAC)) return word_t'(1 << GIVENS_FRAC);
    if (scaled < -WIDE_W'(1 << GIVENS_FRAC)) return word_t'(-(1 << GIVENS_FRAC));
    return scaled[DATA_W-1:0];
  endfunction

endpackage
