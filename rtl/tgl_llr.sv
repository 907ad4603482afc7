// Max-log LLRs of each RE from its candidate list.
module tgl_llr
  import tgl_pkg::*;
#(
    parameter bit LR_EN = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
          tgl_ctl_if.unit        ctl,
          tgl_cand_if.sink       cand,
          tgl_llr_ld_if.consumer llr_ld,
          tgl_res_if.source      res,
          tgl_rel_if.source      rel
);

  // SIZES AND WIDTHS
  localparam int ENTRIES = 2;
  localparam int CANDS = CAND_PER_BEAT;
  localparam int SLOT_BITS = $clog2(MAX_K);
  localparam int BEAT_W = $clog2(LIST_BEATS);
  localparam int LABELS = 4;  // label bits per real dimension
  localparam int BITS = 2 * LABELS;  // bits per layer
  localparam int AMP_W = Z_W + 2;
  localparam int SQ_W = 2 * (Z_W + 1);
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
  localparam int QUOT_W = DIFF_W - LLR_SHIFT;
  localparam int PIPE_DEPTH = 12;
  localparam int MIN_STAGE = 6;  // stage that closes the running minima

  if (LR_EN) begin : g_reduction_error
    $error(
        "tgl_llr: LR_EN = 1 needs the back-transform s' = Tz, which this unit does not have yet"
    );
  end

  if (LLR_LAT != PIPE_DEPTH) begin : g_latency_error
    $error("tgl_llr: pipeline depth %0d differs from LLR_LAT %0d", PIPE_DEPTH, LLR_LAT);
  end

  typedef logic signed [MPRIME_W-1:0] mprime_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [MAX_LEVELS-1:0][LABELS-1:0] labels_t;

  // Per-beat pipeline tag
  typedef struct packed {
    logic              first;
    logic              entry;
    logic [BEAT_W-1:0] beat;
    mod_e              modulation;
  } tag_t;

  logic datapath_reset;
  assign datapath_reset = !rst_n || ctl.dp_reset;

  // LABELS
  function automatic logic signed [Z_W-1:0] clamp_z(input mod_e modulation,
                                                    input logic signed [Z_W-1:0] z);
    if (z < omega_min(modulation)) return omega_min(modulation);
    if (z > omega_max(modulation)) return omega_max(modulation);
    return z;
  endfunction

  // Bit 0 is b0 on I or b1 on Q, and so on up the dimension.
  function automatic logic [LABELS-1:0] dimension_label(input mod_e modulation,
                                                        input logic signed [Z_W-1:0] z);
    logic signed [     Z_W:0] level;
    logic        [     Z_W:0] remainder;
    logic        [     Z_W:0] half;
    logic        [LABELS-1:0] label;
    int                       bits_per_dim;
    level = (Z_W + 1)'(2 * int'(z) - 1);
    bits_per_dim = int'(modulation) + 1;
    label = '0;
    label[0] = level < 0;
    remainder = level < 0 ? -level : level;
    for (int position = 1; position < LABELS; position++) begin
      if (position < bits_per_dim) begin
        half = (Z_W + 1)'(1) << (bits_per_dim - position);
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

  // CONSUMER CACHE
  // T is not stored while reduction is absent.
  logic unused_transform;
  assign unused_transform = ^llr_ld.data.t;

  logic [  PERM_W-1:0] cache_perm  [ENTRIES];
  logic [  DATA_W-1:0] cache_sigma2[ENTRIES];
  logic [INV_S2_W-1:0] cache_inv_s2[ENTRIES];
  logic                cache_error [ENTRIES];

  always_ff @(posedge clk) begin
    if (llr_ld.valid) begin
      cache_perm[llr_ld.entry]   <= llr_ld.data.perm;
      cache_sigma2[llr_ld.entry] <= llr_ld.data.sigma2;
      cache_inv_s2[llr_ld.entry] <= llr_ld.data.inv_s2;
      cache_error[llr_ld.entry]  <= llr_ld.data.error;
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

  // CANDIDATE CARRY
  labels_t                label_pipe [5][CANDS];
  logic                   cvalid_pipe[5][CANDS];
  logic    [METRIC_W-1:0] metric_pipe[4][CANDS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int i = 0; i < MAX_LEVELS; i++) begin
        label_pipe[0][c][i] <=
            dimension_label(cand.sb.modulation, clamp_z(cand.sb.modulation, cand.cand[c].z[i]));
      end
      cvalid_pipe[0][c] <= cand.cand[c].valid;
      metric_pipe[0][c] <= cand.cand[c].metric;
      for (int s = 1; s < 5; s++) begin
        label_pipe[s][c]  <= label_pipe[s-1][c];
        cvalid_pipe[s][c] <= cvalid_pipe[s-1][c];
      end
      for (int s = 1; s < 4; s++) metric_pipe[s][c] <= metric_pipe[s-1][c];
    end
  end

  // STAGE 0: SQUARED AMPLITUDES
  logic [SQ_W-1:0] square[CANDS][MAX_LEVELS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int i = 0; i < MAX_LEVELS; i++) begin
        logic signed [AMP_W-1:0] amplitude;
        amplitude = AMP_W'(2 * int'(signed'(cand.cand[c].z[i])) - 1);
        if (LAYER_W'(i / 2) < cand.sb.layers)
          square[c][i] <= SQ_W'((2 * AMP_W)'(amplitude) * (2 * AMP_W)'(amplitude));
        else square[c][i] <= '0;
      end
    end
  end

  // STAGE 1: SIXTEEN TO FOUR
  logic [ENERGY_W-1:0] energy_part[CANDS][4];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int h = 0; h < 4; h++) begin
        energy_part[c][h] <= ENERGY_W'(square[c][4*h]) + ENERGY_W'(square[c][4*h+1])
                           + ENERGY_W'(square[c][4*h+2]) + ENERGY_W'(square[c][4*h+3]);
      end
    end
  end

  // STAGE 2: ENERGY
  logic [ENERGY_W-1:0] energy[CANDS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      energy[c] <= energy_part[c][0] + energy_part[c][1] + energy_part[c][2] + energy_part[c][3];
    end
  end

  // STAGE 3: REGULARIZATION TERM AND SCALE PRODUCT
  logic [           CORR_W-1:0] correction    [CANDS];
  logic [         SC_RAW_W-1:0] scale_product;
  logic [SC_RAW_W-SC_SHIFT-1:0] scale_raw;
  logic [         INV_S2_W-1:0] inv_s2_read;
  logic [        FOUR_A2_W-1:0] four_a2_read;

  assign inv_s2_read   = cache_inv_s2[tag[2].entry];
  assign four_a2_read  = four_a2(tag[2].modulation);
  assign scale_product = SC_RAW_W'(inv_s2_read) * SC_RAW_W'(four_a2_read);

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      correction[c] <= CORR_W'(cache_sigma2[tag[2].entry]) * CORR_W'(energy[c]);
    end
    scale_raw <= (SC_RAW_W - SC_SHIFT)'(scale_product >> SC_SHIFT);
  end

  // STAGE 4: CORRECTED METRIC
  mprime_t                   mprime[CANDS];
  logic    [LLR_SCALE_W-1:0] scale;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      mprime[c] <= mprime_t'(metric_pipe[3][c]) - mprime_t'(correction[c][CORR_W-1:CORR_SHIFT]);
    end
    if (scale_raw[SC_RAW_W-SC_SHIFT-1:LLR_SCALE_W] != '0) scale <= '1;
    else scale <= scale_raw[LLR_SCALE_W-1:0];
  end

  // STAGE 5: BEST OF THE BEAT AND SCALE HALVES
  // One compare of the two candidates serves every bit, and the scaled metric keeps the
  // order of m' because the scale is never negative.
  logic second_lower;
  logic [1:0][MAX_LEVELS-1:0][LABELS-1:0] beat_has;  // [bit value] some candidate of the beat
  logic [1:0][MAX_LEVELS-1:0][LABELS-1:0] beat_pick;  // [bit value] candidate 1 is the best
  mprime_t beat_mprime[CANDS];
  logic signed [PARTIAL_W-1:0] partial_low[CANDS];
  logic signed [PARTIAL_W-1:0] partial_high[CANDS];

  assign second_lower = mprime[1] < mprime[0];

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < MAX_LEVELS; i++) begin
        for (int j = 0; j < LABELS; j++) begin
          logic qualify_0;
          logic qualify_1;
          qualify_0 = cvalid_pipe[4][0] && (label_pipe[4][0][i][j] == 1'(v));
          qualify_1 = cvalid_pipe[4][1] && (label_pipe[4][1][i][j] == 1'(v));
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

  // STAGE 6: RUNNING MINIMA AND SCALED METRICS
  // The minima and the scaled metrics are read two cycles after the last beat. The next
  // list's first beat overwrites them at the end of that cycle at the earliest, so one copy
  // is enough for lists four cycles apart.
  logic    [          1:0][MAX_LEVELS-1:0][LABELS-1:0] min_has;
  mprime_t                                             min_mprime [    2] [MAX_LEVELS][LABELS];
  logic    [SLOT_BITS-1:0]                             min_slot   [    2] [MAX_LEVELS][LABELS];
  scaled_t                                             cand_scaled[MAX_K];

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < MAX_LEVELS; i++) begin
        for (int j = 0; j < LABELS; j++) begin
          mprime_t offer;
          offer = beat_pick[v][i][j] ? beat_mprime[1] : beat_mprime[0];
          if (tag_valid[5] && beat_has[v][i][j]
              && (tag[5].first || !min_has[v][i][j] || offer < min_mprime[v][i][j])) begin
            min_mprime[v][i][j] <= offer;
            min_slot[v][i][j]   <= {tag[5].beat, beat_pick[v][i][j]};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (datapath_reset) begin
      min_has <= '0;
    end else if (tag_valid[5]) begin
      if (tag[5].first) min_has <= beat_has;
      else min_has <= min_has | beat_has;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid[5]) begin
      for (int c = 0; c < CANDS; c++) begin
        cand_scaled[{
          tag[5].beat, 1'(c)
        }] <= (scaled_t'(partial_high[c]) <<< HALF_SC_W) + scaled_t'(partial_low[c]);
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
  // Every ordered pair of candidates gets its clamped LLR, and the minima only select one. This
  // keeps the slot multiplexer out of the wide subtraction.
  logic        [    LLR_W-1:0]                             pair_llr   [MAX_K][     MAX_K];
  logic        [          1:0][MAX_LEVELS-1:0][LABELS-1:0] final_has;
  logic        [SLOT_BITS-1:0]                             final_slot [    2][MAX_LEVELS] [LABELS];
  logic signed [   DIFF_W-1:0]                             round_bias;

  assign round_bias = DIFF_W'(1) <<< (LLR_SHIFT - 1);

  always_ff @(posedge clk) begin
    final_has  <= min_has;
    final_slot <= min_slot;
    for (int one = 0; one < MAX_K; one++) begin
      for (int zero = 0; zero < MAX_K; zero++) begin
        logic signed [DIFF_W-1:0] difference;
        logic signed [QUOT_W-1:0] quotient;
        difference = DIFF_W'(cand_scaled[one]) - DIFF_W'(cand_scaled[zero]) + round_bias;
        quotient   = QUOT_W'(difference >>> LLR_SHIFT);
        if (one == zero) pair_llr[one][zero] <= '0;
        else if (quotient > QUOT_W'(LLR_CLAMP)) pair_llr[one][zero] <= LLR_W'(LLR_CLAMP);
        else if (quotient < -QUOT_W'(LLR_CLAMP)) pair_llr[one][zero] <= -LLR_W'(LLR_CLAMP);
        else pair_llr[one][zero] <= quotient[LLR_W-1:0];
      end
    end
  end

  // FINAL 2: CLAMPS AND MASKS
  logic [MAX_LAYERS-1:0][BITS-1:0][LLR_W-1:0] llr_out;
  logic [    PERM_W-1:0]                      perm_out;
  logic                                       error_out;
  logic                                       final_erasure;
  logic [   LAYER_W-1:0]                      final_layers;
  logic                                       final_entry;
  int                                         final_bits;

  assign final_erasure = sb_line[PIPE_DEPTH-2].erasure;
  assign final_layers  = sb_line[PIPE_DEPTH-2].layers;
  assign final_entry   = sb_line[PIPE_DEPTH-2].entry;
  assign final_bits    = bits_per_symbol(sb_line[PIPE_DEPTH-2].modulation);

  always_ff @(posedge clk) begin
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int b = 0; b < BITS; b++) begin
        logic has_0;
        logic has_1;
        has_0 = final_has[0][2*k+b%2][b/2];
        has_1 = final_has[1][2*k+b%2][b/2];
        if (final_erasure || LAYER_W'(k) >= final_layers || b >= final_bits) begin
          llr_out[k][b] <= '0;
        end else if (has_0 && has_1) begin
          llr_out[k][b] <= pair_llr[final_slot[1][2*k+b%2][b/2]][final_slot[0][2*k+b%2][b/2]];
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
  assign res.llr   = llr_out;

  // RELEASE
  assign rel.valid = res.valid && sb_line[PIPE_DEPTH-1].last_of_job;
  assign rel.bank  = sb_line[PIPE_DEPTH-1].bank;
  assign rel.slot  = sb_line[PIPE_DEPTH-1].slot;

endmodule
