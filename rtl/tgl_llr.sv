// Max-log LLRs of each RE from its candidate list, and the list of a store job.
module tgl_llr
  import tgl_pkg::*;
#(
    parameter bit LR_EN   = 1'b1,
    parameter bit ITER_EN = 1'b1,
    parameter int LAYERS  = MAX_LAYERS  // layers with a datapath, the others read as zero
) (
    input logic                  clk,
    input logic                  rst_n,
          tgl_ctl_if.unit        ctl,
          tgl_cand_if.sink       cand,
          tgl_llr_ld_if.consumer llr_ld,
          tgl_res_if.source      res,
          tgl_rel_if.source      rel,
          tgl_store_if.source    store
);

  // SIZES AND WIDTHS
  localparam int ENTRIES = 2;
  localparam int CANDS = CAND_PER_BEAT;
  localparam int SLOT_BITS = $clog2(MAX_K);
  localparam int BEAT_W = $clog2(LIST_BEATS);
  localparam int LEVELS = 2 * LAYERS;
  localparam int ENERGY_PARTS = LEVELS / 4;
  localparam int LABELS = 4;  // label bits per real dimension
  localparam int BITS = 2 * LABELS;  // bits per layer
  localparam int BACK_STAGES = 3;
  localparam int X_W = $clog2(MAX_LEVELS * T_MAX * (1 << (Z_W - 1)) + 1) + 1;  // x = T z, exact
  localparam int AMP_W = LR_EN ? X_W + 1 : Z_W + 2;  // 2x - 1 before saturation
  localparam int E_W = 9;  // e = sat(2x - 1, 9)
  localparam int LEVEL_BITS = 6;  // clamped level v
  localparam int SQ_W = 2 * E_W - 1;
  localparam int SQ_LOW = 1 << (2 * E_W - 2);  // e = -256
  localparam int SQ_HIGH = ((1 << (E_W - 1)) - 1) * ((1 << (E_W - 1)) - 1);  // e = 255
  localparam int ENERGY_W = SQ_W + $clog2(MAX_LEVELS);
  localparam int CORR_W = DATA_W + ENERGY_W;
  localparam int CORR_SHIFT = 10;
  localparam int MPRIME_W = CORR_W - CORR_SHIFT + 2;
  localparam int SC_RAW_W = INV_S2_W + FOUR_A2_W;
  localparam int SC_SHIFT = 14;
  localparam int HALF_SC_W = LLR_SCALE_W / 2;
  localparam int PARTIAL_W = MPRIME_W + HALF_SC_W + 1;
  localparam int SCALED_W = MPRIME_W + LLR_SCALE_W;
  localparam int DIFF_W = SCALED_W + 1;
  localparam int LLR_SHIFT = 22;
  localparam int ROUND_BIAS = 1 << (LLR_SHIFT - 1);
  localparam int SPLIT = LLR_SHIFT + LLR_W - 1;  // (LLR_CLAMP + 1) << LLR_SHIFT is 2^SPLIT
  localparam int HIGH_W = DIFF_W - SPLIT;
  localparam int BASE_W = $bits(llr_base_t);

  // STAGES
  localparam int SQUARE_STAGE = BACK_STAGES;
  localparam int NOISE_STAGE = SQUARE_STAGE + 3;  // reads sigma^2 and 1/sigma^2
  localparam int MPRIME_STAGE = NOISE_STAGE + 1;
  localparam int BEST_STAGE = MPRIME_STAGE + 1;
  localparam int MIN_STAGE = BEST_STAGE + 1;  // closes the running minima
  localparam int PIPE_DEPTH = MIN_STAGE + LIST_BEATS + 2;

  if (LLR_LAT != PIPE_DEPTH) begin : g_latency_error
    $error("tgl_llr: pipeline depth %0d differs from LLR_LAT %0d", PIPE_DEPTH, LLR_LAT);
  end

  if (LLR_CLAMP != (1 << (LLR_W - 1)) - 1) begin : g_clamp_error
    $error("tgl_llr: clamp %0d is not the largest %0d-bit quotient", LLR_CLAMP, LLR_W);
  end

  if (LAYERS < 2 || LAYERS > MAX_LAYERS || LAYERS % 2 != 0) begin : g_layers_error
    $error("tgl_llr: %0d layers, expected an even count up to %0d", LAYERS, MAX_LAYERS);
  end

  typedef logic signed [MPRIME_W-1:0] mprime_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [LEVELS-1:0][LABELS-1:0] labels_t;
  typedef logic signed [LEVEL_BITS-1:0] level_t;

  // Per-beat pipeline tag
  typedef struct packed {
    logic               first;
    logic               entry;
    logic [BEAT_W-1:0]  beat;
    mod_e               modulation;
    logic [LAYER_W-1:0] layers;
  } tag_t;

  logic datapath_reset;
  assign datapath_reset = !rst_n || ctl.dp_reset;

  // LABELS
  // The level is clamped to the constellation, +-(2^m - 1) for m bits per dimension.
  function automatic level_t clamp_level(input mod_e modulation,
                                         input logic signed [AMP_W-1:0] amplitude);
    logic signed [AMP_W-1:0] top;
    top = AMP_W'((1 << (int'(modulation) + 1)) - 1);
    if (amplitude > top) return LEVEL_BITS'(top);
    if (amplitude < -top) return LEVEL_BITS'(-top);
    return amplitude[LEVEL_BITS-1:0];
  endfunction

  // Bit 0 is b0 on I or b1 on Q, and so on up the dimension.
  function automatic logic [LABELS-1:0] dimension_label(input mod_e modulation,
                                                        input level_t level);
    logic [LEVEL_BITS-1:0] remainder;
    logic [LEVEL_BITS-1:0] half;
    logic [    LABELS-1:0] label;
    int                    bits_per_dim;
    bits_per_dim = int'(modulation) + 1;
    label = '0;
    label[0] = level < 0;
    remainder = level < 0 ? -level : level;
    for (int position = 1; position < LABELS; position++) begin
      if (position < bits_per_dim) begin
        half = LEVEL_BITS'(1) << (bits_per_dim - position);
        if (remainder < half) begin
          remainder = half - remainder;
        end else begin
          label[position] = 1'b1;
          remainder = remainder - half;
        end
      end
    end
    return label;
  endfunction

  // e^2 of e = sat(2x - 1, 9), squared before the saturation select
  function automatic logic [SQ_W-1:0] level_square(input logic signed [AMP_W-1:0] amplitude);
    logic signed [    E_W-1:0] low;
    logic        [AMP_W-E_W:0] upper;
    low   = amplitude[E_W-1:0];
    upper = amplitude[AMP_W-1:E_W-1];
    if (upper == '0 || upper == '1) return SQ_W'((2 * E_W)'(low) * (2 * E_W)'(low));
    if (amplitude < 0) return SQ_W'(SQ_LOW);
    return SQ_W'(SQ_HIGH);
  endfunction

  // CONSUMER CACHE
  llr_base_t                ld_base;
  logic      [  PERM_W-1:0] cache_perm  [ENTRIES];
  logic      [  DATA_W-1:0] cache_sigma2[ENTRIES];
  logic      [INV_S2_W-1:0] cache_inv_s2[ENTRIES];
  logic                     cache_error [ENTRIES];

  assign ld_base = llr_ld.data[BASE_W-1:0];

  always_ff @(posedge clk) begin
    if (llr_ld.valid && llr_ld.beat == '0) begin
      cache_perm[llr_ld.entry]   <= ld_base.perm;
      cache_sigma2[llr_ld.entry] <= ld_base.sigma2;
      cache_inv_s2[llr_ld.entry] <= ld_base.inv_s2;
      cache_error[llr_ld.entry]  <= ld_base.error;
    end
  end

  // BEAT INDEX
  logic [BEAT_W-1:0] beat_count;
  tag_t              in_tag;

  always_ff @(posedge clk) begin
    if (datapath_reset) beat_count <= '0;
    else if (cand.valid) beat_count <= cand.first ? BEAT_W'(1) : beat_count + 1'b1;
  end

  assign in_tag.first      = cand.first;
  assign in_tag.entry      = cand.sb.entry;
  assign in_tag.beat       = cand.first ? '0 : beat_count;
  assign in_tag.modulation = cand.sb.modulation;
  assign in_tag.layers     = cand.sb.layers;

  // TAG PIPELINE
  logic [MIN_STAGE-1:0] tag_valid;
  tag_t                 tag       [MIN_STAGE];

  always_ff @(posedge clk) begin
    if (datapath_reset) tag_valid <= '0;
    else tag_valid <= {tag_valid[MIN_STAGE-2:0], cand.valid};
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    for (int s = 1; s < MIN_STAGE; s++) tag[s] <= tag[s-1];
  end

  // STAGES 0 TO 2: BACK-TRANSFORM
  logic [CANDS-1:0][MAX_LEVELS-1:0][  Z_W-1:0] in_z;
  logic [CANDS-1:0][    LEVELS-1:0][AMP_W-1:0] amplitude;

  for (genvar c = 0; c < CANDS; c++) begin : g_z
    assign in_z[c] = cand.cand[c].z;
  end

  if (LR_EN) begin : g_back
    tgl_llr_back #(
        .CANDS  (CANDS),
        .AMP_W  (AMP_W),
        .ROWS   (LEVELS),
        .COLUMNS(LEVELS)
    ) u_back (
        .clk      (clk),
        .ld_valid (llr_ld.valid),
        .ld_entry (llr_ld.entry),
        .ld_beat  (llr_ld.beat),
        .ld_data  (llr_ld.data),
        .in_entry (cand.sb.entry),
        .in_layers(cand.sb.layers),
        .in_z     (in_z),
        .amp      (amplitude)
    );
  end else begin : g_direct
    // Without reduction x = z, delayed to the same stage as the back-transform.
    logic [CANDS-1:0][LEVELS-1:0][AMP_W-1:0] amp_line[BACK_STAGES];
    logic unused_load;

    assign unused_load = ^llr_ld.data[PREP_W-1:BASE_W];

    always_ff @(posedge clk) begin
      for (int c = 0; c < CANDS; c++) begin
        for (int i = 0; i < LEVELS; i++) begin
          amp_line[0][c][i] <= AMP_W'(2 * int'(signed'(in_z[c][i])) - 1);
        end
      end
      for (int s = 1; s < BACK_STAGES; s++) amp_line[s] <= amp_line[s-1];
    end

    assign amplitude = amp_line[BACK_STAGES-1];
  end

  // STAGE 3: SQUARES AND LABELS
  mod_e               square_modulation;
  logic    [SQ_W-1:0] square            [CANDS] [LEVELS];
  labels_t            level_label       [CANDS];

  assign square_modulation = tag[SQUARE_STAGE-1].modulation;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int i = 0; i < LEVELS; i++) begin
        if (LAYER_W'(i / 2) < tag[SQUARE_STAGE-1].layers) begin
          square[c][i] <= level_square(amplitude[c][i]);
        end else begin
          square[c][i] <= '0;
        end
        level_label[c][i] <= dimension_label(
            square_modulation, clamp_level(square_modulation, amplitude[c][i])
        );
      end
    end
  end

  // CANDIDATE CARRY
  // Stage s of a pipe holds the value that belongs with stage s of the datapath.
  labels_t                label_pipe [SQUARE_STAGE+1:MPRIME_STAGE][CANDS];
  logic                   cvalid_pipe[             0:MPRIME_STAGE][CANDS];
  logic    [METRIC_W-1:0] metric_pipe[              0:NOISE_STAGE][CANDS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      cvalid_pipe[0][c] <= cand.cand[c].valid;
      metric_pipe[0][c] <= cand.cand[c].metric;
      for (int s = 1; s <= MPRIME_STAGE; s++) cvalid_pipe[s][c] <= cvalid_pipe[s-1][c];
      for (int s = 1; s <= NOISE_STAGE; s++) metric_pipe[s][c] <= metric_pipe[s-1][c];
      label_pipe[SQUARE_STAGE+1][c] <= level_label[c];
      for (int s = SQUARE_STAGE + 2; s <= MPRIME_STAGE; s++) label_pipe[s][c] <= label_pipe[s-1][c];
    end
  end

  // STAGE 4: SIXTEEN TO FOUR
  logic [ENERGY_W-1:0] energy_part[CANDS][ENERGY_PARTS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int h = 0; h < ENERGY_PARTS; h++) begin
        energy_part[c][h] <= ENERGY_W'(square[c][4*h]) + ENERGY_W'(square[c][4*h+1])
                           + ENERGY_W'(square[c][4*h+2]) + ENERGY_W'(square[c][4*h+3]);
      end
    end
  end

  // STAGE 5: ENERGY
  logic [ENERGY_W-1:0] energy[CANDS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      logic [ENERGY_W-1:0] sum;
      sum = '0;
      for (int h = 0; h < ENERGY_PARTS; h++) sum = sum + energy_part[c][h];
      energy[c] <= sum;
    end
  end

  // STAGE 6: REGULARIZATION TERM AND SCALE PRODUCT
  logic [           CORR_W-1:0] correction    [CANDS];
  logic [         SC_RAW_W-1:0] scale_product;
  logic [SC_RAW_W-SC_SHIFT-1:0] scale_raw;
  logic [         INV_S2_W-1:0] inv_s2_read;
  logic [        FOUR_A2_W-1:0] four_a2_read;

  assign inv_s2_read   = cache_inv_s2[tag[NOISE_STAGE-1].entry];
  assign four_a2_read  = four_a2(tag[NOISE_STAGE-1].modulation);
  assign scale_product = SC_RAW_W'(inv_s2_read) * SC_RAW_W'(four_a2_read);

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      correction[c] <= CORR_W'(cache_sigma2[tag[NOISE_STAGE-1].entry]) * CORR_W'(energy[c]);
    end
    scale_raw <= (SC_RAW_W - SC_SHIFT)'(scale_product >> SC_SHIFT);
  end

  // STAGE 7: CORRECTED METRIC
  mprime_t                   mprime[CANDS];
  logic    [LLR_SCALE_W-1:0] scale;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      mprime[c] <= mprime_t'(metric_pipe[NOISE_STAGE][c])
                 - mprime_t'(correction[c][CORR_W-1:CORR_SHIFT]);
    end
    if (scale_raw[SC_RAW_W-SC_SHIFT-1:LLR_SCALE_W] != '0) scale <= '1;
    else scale <= scale_raw[LLR_SCALE_W-1:0];
  end

  // STAGE 8: BEST OF THE BEAT AND SCALE HALVES
  // One compare of the two candidates serves every bit, and the scaled metric keeps the
  // order of m' because the scale is never negative.
  logic second_lower;
  logic [1:0][LEVELS-1:0][LABELS-1:0] beat_has;  // [bit value] some candidate of the beat
  logic [1:0][LEVELS-1:0][LABELS-1:0] beat_pick;  // [bit value] candidate 1 is the best
  mprime_t beat_mprime[CANDS];
  logic signed [PARTIAL_W-1:0] partial_low[CANDS];
  logic signed [PARTIAL_W-1:0] partial_high[CANDS];

  assign second_lower = mprime[1] < mprime[0];

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < LEVELS; i++) begin
        for (int j = 0; j < LABELS; j++) begin
          logic qualify_0;
          logic qualify_1;
          qualify_0 = cvalid_pipe[MPRIME_STAGE][0] && (label_pipe[MPRIME_STAGE][0][i][j] == 1'(v));
          qualify_1 = cvalid_pipe[MPRIME_STAGE][1] && (label_pipe[MPRIME_STAGE][1][i][j] == 1'(v));
          beat_has[v][i][j]  <= qualify_0 || qualify_1;
          beat_pick[v][i][j] <= qualify_1 && (!qualify_0 || second_lower);
        end
      end
    end
    for (int c = 0; c < CANDS; c++) begin
      beat_mprime[c] <= mprime[c];
      partial_low[c] <= PARTIAL_W'(mprime[c]) * PARTIAL_W'(signed'({1'b0, scale[0+:HALF_SC_W]}));
      partial_high[c] <= PARTIAL_W'(mprime[c])
                       * PARTIAL_W'(signed'({1'b0, scale[HALF_SC_W+:HALF_SC_W]}));
    end
  end

  // STAGE 9: RUNNING MINIMA AND SCALED METRICS
  // The minima and the scaled metrics are read two cycles after the last beat. The next
  // list's first beat overwrites them at the end of that cycle at the earliest, so one copy
  // is enough for lists four cycles apart.
  logic    [          1:0][LEVELS-1:0][LABELS-1:0] min_has;
  mprime_t                                         min_mprime [    2] [LEVELS][LABELS];
  logic    [SLOT_BITS-1:0]                         min_slot   [    2] [LEVELS][LABELS];
  scaled_t                                         cand_scaled[MAX_K];
  diff_t                                           cand_biased[MAX_K];

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < LEVELS; i++) begin
        for (int j = 0; j < LABELS; j++) begin
          mprime_t offer;
          offer = beat_pick[v][i][j] ? beat_mprime[1] : beat_mprime[0];
          if (tag_valid[BEST_STAGE] && beat_has[v][i][j]
              && (tag[BEST_STAGE].first || !min_has[v][i][j] || offer < min_mprime[v][i][j])) begin
            min_mprime[v][i][j] <= offer;
            min_slot[v][i][j]   <= {tag[BEST_STAGE].beat, beat_pick[v][i][j]};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (datapath_reset) begin
      min_has <= '0;
    end else if (tag_valid[BEST_STAGE]) begin
      if (tag[BEST_STAGE].first) min_has <= beat_has;
      else min_has <= min_has | beat_has;
    end
  end

  // The minuend of the pair differences is held apart with the round bias added, so the
  // differences have two inputs and each register drives half of their fan-out.
  always_ff @(posedge clk) begin
    if (tag_valid[BEST_STAGE]) begin
      for (int c = 0; c < CANDS; c++) begin
        scaled_t scaled;
        scaled = (scaled_t'(partial_high[c]) <<< HALF_SC_W) + scaled_t'(partial_low[c]);
        cand_scaled[{tag[BEST_STAGE].beat, 1'(c)}] <= scaled;
        cand_biased[{tag[BEST_STAGE].beat, 1'(c)}] <= DIFF_W'(scaled) + DIFF_W'(ROUND_BIAS);
      end
    end
  end

  // SIDEBAND DELAY
  logic   [PIPE_DEPTH-1:0] valid_line;
  re_sb_t                  sb_line    [PIPE_DEPTH];

  always_ff @(posedge clk) begin
    if (datapath_reset) valid_line <= '0;
    else valid_line <= {valid_line[PIPE_DEPTH-2:0], cand.valid && cand.first};
  end

  always_ff @(posedge clk) begin
    sb_line[0] <= cand.sb;
    for (int s = 1; s < PIPE_DEPTH; s++) sb_line[s] <= sb_line[s-1];
  end

  // FINAL 1: DIFFERENCES OF CANDIDATE PAIRS
  // Every ordered pair of candidates gets its quotient and clamp flags, and the minima only
  // select one. This keeps the slot multiplexer out of the wide subtraction.
  // The difference is split at the clamp bit, and the upper part is formed for either borrow of
  // the lower part, so that no carry runs the whole width. The quotient exceeds the clamp when
  // the upper part is positive, and falls below it when that part is under -1, or -1 with the
  // quotient bits of the lower part all zero.
  logic [    LLR_W-1:0]                         pair_quotient[MAX_K][ MAX_K];
  logic                                         pair_above   [MAX_K][ MAX_K];
  logic                                         pair_below   [MAX_K][ MAX_K];
  logic [          1:0][LEVELS-1:0][LABELS-1:0] final_has;
  logic [SLOT_BITS-1:0]                         final_slot   [    2][LEVELS] [LABELS];

  always_ff @(posedge clk) begin
    final_has  <= min_has;
    final_slot <= min_slot;
    for (int one = 0; one < MAX_K; one++) begin
      for (int zero = 0; zero < MAX_K; zero++) begin
        diff_t                    minuend;
        diff_t                    subtrahend;
        logic        [   SPLIT:0] low;
        logic                     borrow;
        logic signed [HIGH_W-1:0] high       [2];  // [borrow]
        logic        [       1:0] above;
        logic        [       1:0] below;
        minuend = cand_biased[one];
        subtrahend = DIFF_W'(cand_scaled[zero]);
        low = {1'b0, minuend[SPLIT-1:0]} - {1'b0, subtrahend[SPLIT-1:0]};
        borrow = low[SPLIT];
        for (int b = 0; b < 2; b++) begin
          high[b]  = minuend[DIFF_W-1:SPLIT] - subtrahend[DIFF_W-1:SPLIT] - HIGH_W'(b);
          above[b] = high[b] > 0;
          below[b] = high[b] < -1 || (high[b] == -1 && low[SPLIT-1:LLR_SHIFT] == '0);
        end
        if (one == zero) begin
          pair_quotient[one][zero] <= '0;
          pair_above[one][zero]    <= 1'b0;
          pair_below[one][zero]    <= 1'b0;
        end else begin
          pair_quotient[one][zero] <= {high[borrow][0], low[SPLIT-1:LLR_SHIFT]};
          pair_above[one][zero]    <= above[borrow];
          pair_below[one][zero]    <= below[borrow];
        end
      end
    end
  end

  // FINAL 2: CLAMPS AND MASKS
  logic [ LAYERS-1:0][BITS-1:0][LLR_W-1:0] llr_out;
  logic [ PERM_W-1:0]                      perm_out;
  logic                                    error_out;
  logic                                    final_erasure;
  logic [LAYER_W-1:0]                      final_layers;
  logic                                    final_entry;
  int                                      final_bits;

  assign final_erasure = sb_line[PIPE_DEPTH-2].erasure;
  assign final_layers  = sb_line[PIPE_DEPTH-2].layers;
  assign final_entry   = sb_line[PIPE_DEPTH-2].entry;
  assign final_bits    = bits_per_symbol(sb_line[PIPE_DEPTH-2].modulation);

  always_ff @(posedge clk) begin
    for (int k = 0; k < LAYERS; k++) begin
      for (int b = 0; b < BITS; b++) begin
        logic                 has_0;
        logic                 has_1;
        logic [SLOT_BITS-1:0] one;
        logic [SLOT_BITS-1:0] zero;
        has_0 = final_has[0][2*k+b%2][b/2];
        has_1 = final_has[1][2*k+b%2][b/2];
        if (final_erasure || LAYER_W'(k) >= final_layers || b >= final_bits) begin
          llr_out[k][b] <= '0;
        end else if (has_0 && has_1) begin
          one  = final_slot[1][2*k+b%2][b/2];
          zero = final_slot[0][2*k+b%2][b/2];
          if (pair_above[one][zero]) llr_out[k][b] <= LLR_W'(LLR_CLAMP);
          else if (pair_below[one][zero]) llr_out[k][b] <= -LLR_W'(LLR_CLAMP);
          else llr_out[k][b] <= pair_quotient[one][zero];
        end else if (has_0) begin
          llr_out[k][b] <= LLR_W'(LLR_CLAMP);
        end else if (has_1) begin
          llr_out[k][b] <= -LLR_W'(LLR_CLAMP);
        end else begin
          llr_out[k][b] <= '0;
        end
      end
    end
    perm_out  <= cache_perm[final_entry];
    error_out <= cache_error[final_entry];
  end

  // OUTPUT
  // A framing error of the matrix marks every RE detected with its context.
  always_comb begin
    res.sb       = sb_line[PIPE_DEPTH-1];
    res.sb.error = sb_line[PIPE_DEPTH-1].error || error_out;
  end

  assign res.valid = valid_line[PIPE_DEPTH-1];
  assign res.perm  = perm_out;
  assign res.llr   = (MAX_LAYERS * BITS * LLR_W)'(llr_out);

  // RELEASE
  assign rel.valid = res.valid && sb_line[PIPE_DEPTH-1].last_of_job;
  assign rel.bank  = sb_line[PIPE_DEPTH-1].bank;
  assign rel.slot  = sb_line[PIPE_DEPTH-1].slot;

  // STORE
  if (ITER_EN) begin : g_store
    labels_t                                    beat_labels   [CANDS];
    logic                                       beat_valid    [CANDS];
    mprime_t                                    beat_best;
    logic                                       beat_best_has;
    labels_t                                    list_labels   [MAX_K];
    logic                                       list_valid    [MAX_K];
    mprime_t                                    list_mprime   [MAX_K];
    logic    [LLR_SCALE_W-1:0]                  list_scale;
    mprime_t                                    best;
    logic                                       best_has;
    logic                                       store_load;
    logic                                       store_erasure;
    logic    [    LAYER_W-1:0]                  store_layers;
    logic    [      MAX_K-1:0]                  store_valid;
    logic    [      MAX_K-1:0][LAYERS*BITS-1:0] store_bits;
    logic    [      MAX_K-1:0][    DELTA_W-1:0] store_delta;
    logic    [LLR_SCALE_W-1:0]                  store_scale;

    // Best m' of the beat and the list scale
    always_ff @(posedge clk) begin
      for (int c = 0; c < CANDS; c++) begin
        beat_labels[c] <= label_pipe[MPRIME_STAGE][c];
        beat_valid[c]  <= cvalid_pipe[MPRIME_STAGE][c];
      end
      beat_best_has <= cvalid_pipe[MPRIME_STAGE][0] || cvalid_pipe[MPRIME_STAGE][1];
      if (cvalid_pipe[MPRIME_STAGE][1] && (!cvalid_pipe[MPRIME_STAGE][0] || second_lower))
        beat_best <= mprime[1];
      else beat_best <= mprime[0];
      if (tag_valid[MPRIME_STAGE] && tag[MPRIME_STAGE].beat == BEAT_W'(LIST_BEATS - 1)) begin
        list_scale <= scale;
      end
    end

    // Best m' of the list and the candidates by slot
    always_ff @(posedge clk) begin
      if (datapath_reset) begin
        best_has <= 1'b0;
      end else if (tag_valid[BEST_STAGE]) begin
        best_has <= beat_best_has || (!tag[BEST_STAGE].first && best_has);
      end
    end

    always_ff @(posedge clk) begin
      if (tag_valid[BEST_STAGE]) begin
        if (beat_best_has && (tag[BEST_STAGE].first || !best_has || beat_best < best))
          best <= beat_best;
        for (int c = 0; c < CANDS; c++) begin
          list_labels[{tag[BEST_STAGE].beat, 1'(c)}] <= beat_labels[c];
          list_valid[{tag[BEST_STAGE].beat, 1'(c)}]  <= beat_valid[c];
          list_mprime[{tag[BEST_STAGE].beat, 1'(c)}] <= beat_mprime[c];
        end
      end
    end

    // The fields are taken with the pair differences, because the next list overwrites the
    // first slots one cycle later, and they are held until the beat leaves.
    assign store_load    = valid_line[PIPE_DEPTH-3] && sb_line[PIPE_DEPTH-3].pass == PASS_STORE;
    assign store_erasure = sb_line[PIPE_DEPTH-3].erasure;
    assign store_layers  = sb_line[PIPE_DEPTH-3].layers;

    always_ff @(posedge clk) begin
      if (store_load) begin
        for (int slot = 0; slot < MAX_K; slot++) begin
          logic                     keep;
          logic signed [MPRIME_W:0] delta;
          keep  = list_valid[slot] && !store_erasure;
          delta = (MPRIME_W + 1)'(list_mprime[slot]) - (MPRIME_W + 1)'(best);
          store_valid[slot] <= keep;
          if (!keep) store_delta[slot] <= '0;
          else if (delta[MPRIME_W:DELTA_W] != '0) store_delta[slot] <= '1;
          else store_delta[slot] <= delta[DELTA_W-1:0];
          for (int k = 0; k < LAYERS; k++) begin
            for (int b = 0; b < BITS; b++) begin
              store_bits[slot][BITS*k+b] <= keep && LAYER_W'(k) < store_layers
                  && list_labels[slot][2*k+b%2][b/2];
            end
          end
        end
        store_scale <= list_scale;
      end
    end

    assign store.valid      = res.valid && sb_line[PIPE_DEPTH-1].pass == PASS_STORE;
    assign store.sb         = res.sb;
    assign store.perm       = perm_out;
    assign store.scale      = store_scale;
    assign store.cand_valid = store_valid;
    for (genvar slot = 0; slot < MAX_K; slot++) begin : g_bits
      assign store.bits[slot] = LABEL_W'(store_bits[slot]);
    end
    assign store.delta = store_delta;
  end else begin : g_no_store
    assign store.valid      = 1'b0;
    assign store.sb         = '0;
    assign store.perm       = '0;
    assign store.scale      = '0;
    assign store.cand_valid = '0;
    assign store.bits       = '0;
    assign store.delta      = '0;
  end

endmodule
