// Extrinsic list LLRs of one window entry and its a priori LLRs, one entry every two cycles.
module tgl_iter_rescore
  import tgl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic in_valid,
    output logic in_ready,
    input logic [MAX_K-1:0] in_cand_valid,
    input logic [MAX_K-1:0][LABEL_W-1:0] in_bits,
    input logic [MAX_K-1:0][DELTA_W-1:0] in_delta,
    input logic [LLR_SCALE_W-1:0] in_scale,
    input logic [PERM_W-1:0] in_perm,
    input logic [LAYER_W-1:0] in_layers,
    input mod_e in_modulation,
    input logic [MAX_LAYERS*8-1:0][APR_W-1:0] in_apr,  // NR order, packed as on s_apr
    input logic in_erased,
    output logic out_valid,
    output logic [MAX_LAYERS-1:0][7:0][LLR_W-1:0] out_llr  // [sorted layer][bit]
);

  localparam int BITS = MAX_LAYERS * 8;
  localparam int ONES_W = APR_W + $clog2(BITS) + 1;  // sum of up to 64 a priori values
  localparam int Y_W = ONES_W + 1;
  localparam int PRODUCT_W = DELTA_W + LLR_SCALE_W;
  localparam int P_CAP_BIT = 40;  // P is cut at 2^40
  localparam int P_W = P_CAP_BIT + 1;
  localparam int SCORE_SHIFT = 21;
  localparam int SCORE_W = 43;  // 2^21 Y - P within +-2^41
  localparam int DIFF_W = SCORE_W + 1;
  localparam int ROUND_SHIFT = 22;
  localparam int ROUNDED_W = DIFF_W - ROUND_SHIFT;
  localparam int HALF_SHIFT = ROUND_SHIFT - 1;
  localparam int HALF_W = DIFF_W - HALF_SHIFT;  // difference in units of 2^21
  localparam int LLR_WIDE_W = ROUNDED_W + 1;
  localparam int INDEX_W = $clog2(MAX_K);
  localparam int HALF_K = MAX_K / 2;  // candidates per cycle
  localparam int HALF_INDEX_W = INDEX_W - 1;
  localparam int KEY_W = 1 + SCORE_W + INDEX_W;
  localparam int SORT_LEVELS = 6;  // levels of tgl_sort8, which the sideband beside it follows

  typedef logic signed [APR_W-1:0] apr_t;

  // Sideband of every stage
  typedef struct packed {
    logic [MAX_LAYERS-1:0][7:0][APR_W-1:0] apr;         // [sorted layer][bit], zero where unused
    logic [MAX_K-1:0][LABEL_W-1:0]         bits;
    logic [LAYER_W-1:0]                    layers;
    mod_e                                  modulation;
    logic                                  erased;
  } carry_t;

  // Sideband after the labels are gathered
  typedef struct packed {
    logic [MAX_LAYERS-1:0][7:0][APR_W-1:0] apr;
    logic [LAYER_W-1:0]                    layers;
    mod_e                                  modulation;
    logic                                  erased;
  } late_carry_t;

  // Sideband after the a priori term is taken off
  typedef struct packed {
    logic [LAYER_W-1:0] layers;
    mod_e               modulation;
    logic               erased;
  } shape_t;

  logic reset;

  assign reset = !rst_n || dp_reset;

  // STAGE 1: A PRIORI IN SORTED ORDER
  // An RE stays here for two cycles. Candidates 0 to 3 go down the arithmetic stages in the first and
  // candidates 4 to 7 in the second, in which the next RE can already be taken.
  logic   [ MAX_LAYERS-1:0][        7:0][APR_W-1:0] nr_apr;
  logic   [ MAX_LAYERS-1:0][        7:0][APR_W-1:0] sorted_apr;
  logic                                             s1_first;
  logic                                             s1_second;
  logic                                             s1_valid;
  carry_t                                           s1_carry;
  logic   [     HALF_K-1:0]                         s1_cand_valid;  // half in the arithmetic
  logic   [     HALF_K-1:0][DELTA_W-1:0]            s1_delta;
  logic   [     HALF_K-1:0]                         s1_upper_cand_valid;  // candidates 4 to 7
  logic   [     HALF_K-1:0][DELTA_W-1:0]            s1_upper_delta;
  logic   [LLR_SCALE_W-1:0]                         s1_scale;
  logic   [     HALF_K-1:0][LABEL_W-1:0]            half_bits;

  assign in_ready = !s1_first;
  assign s1_valid = s1_first || s1_second;

  always_comb begin
    nr_apr = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        case (in_modulation)
          MOD_QPSK:  if (bit_index < 2) nr_apr[layer][bit_index] = in_apr[2*layer+bit_index];
          MOD_QAM16: if (bit_index < 4) nr_apr[layer][bit_index] = in_apr[4*layer+bit_index];
          MOD_QAM64: if (bit_index < 6) nr_apr[layer][bit_index] = in_apr[6*layer+bit_index];
          default:   nr_apr[layer][bit_index] = in_apr[8*layer+bit_index];
        endcase
      end
    end
  end

  always_comb begin
    for (int sorted = 0; sorted < MAX_LAYERS; sorted++) begin
      sorted_apr[sorted] = (LAYER_W'(sorted) < in_layers) ? nr_apr[in_perm[3*sorted+:3]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) s1_first <= 1'b0;
    else s1_first <= in_valid && in_ready;
  end

  always_ff @(posedge clk) begin
    if (reset) s1_second <= 1'b0;
    else s1_second <= s1_first;
  end

  // The registers load on in_ready rather than on an accepted RE, which keeps the input valid off
  // their enables. Whatever they take without one is never marked valid.
  always_ff @(posedge clk) begin
    if (in_ready) begin
      s1_carry <= '{
          apr: sorted_apr,
          bits: in_bits,
          layers: in_layers,
          modulation: in_modulation,
          erased: in_erased
      };
      s1_upper_cand_valid <= in_cand_valid[MAX_K-1:HALF_K];
      s1_upper_delta <= in_delta[MAX_K-1:HALF_K];
      s1_scale <= in_scale;
    end
  end

  // The upper half is moved into the registers of the arithmetic rather than selected after them,
  // to keep a multiplexer off the multiplier inputs.
  always_ff @(posedge clk) begin
    if (in_ready) begin
      s1_cand_valid <= in_cand_valid[HALF_K-1:0];
      s1_delta <= in_delta[HALF_K-1:0];
    end else begin
      s1_cand_valid <= s1_upper_cand_valid;
      s1_delta <= s1_upper_delta;
    end
  end

  always_comb begin
    for (int cand = 0; cand < HALF_K; cand++) begin
      half_bits[cand] = s1_carry.bits[{s1_second, HALF_INDEX_W'(cand)}];
    end
  end

  // STAGE 2: PARTIAL PRODUCTS OF P, FIRST TWO LEVELS OF THE A PRIORI SUMS
  // Y_c is the sum of every a priori value less twice the sum over the bits that are 1, so each
  // candidate needs one masked sum and the RE needs one plain sum. The sideband moves on second
  // halves only, so each of its registers serves two stages. REs are at least two cycles apart, so
  // none is overwritten early.
  logic        [HALF_K-1:0][3:0][31:0] s2_partial;
  logic signed [ONES_W-1:0]            s2_ones       [HALF_K] [16];
  logic signed [ONES_W-1:0]            s2_total      [    16];
  logic                                s2_valid;
  logic                                s2_second;
  logic        [HALF_K-1:0]            s2_cand_valid;
  carry_t                              s2_carry;

  always_ff @(posedge clk) begin
    if (reset) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_second <= s1_second;
    s2_cand_valid <= s1_cand_valid;
    if (s1_second) s2_carry <= s1_carry;
    for (int cand = 0; cand < HALF_K; cand++) begin
      s2_partial[cand][0] <= 32'(s1_delta[cand][15:0]) * 32'(s1_scale[15:0]);
      s2_partial[cand][1] <= 32'(s1_delta[cand][15:0]) * 32'(s1_scale[31:16]);
      s2_partial[cand][2] <= 32'(s1_delta[cand][23:16]) * 32'(s1_scale[15:0]);
      s2_partial[cand][3] <= 32'(s1_delta[cand][23:16]) * 32'(s1_scale[31:16]);
    end
    for (int group = 0; group < 16; group++) begin
      logic signed [ONES_W-1:0] total;
      total = '0;
      for (int member = 0; member < 4; member++) begin
        total += ONES_W'(apr_t'(s1_carry.apr[(4*group+member)/8][(4*group+member)%8]));
      end
      s2_total[group] <= total;
      for (int cand = 0; cand < HALF_K; cand++) begin
        logic signed [ONES_W-1:0] ones;
        ones = '0;
        for (int member = 0; member < 4; member++) begin
          if (half_bits[cand][4*group+member]) begin
            ones += ONES_W'(apr_t'(s1_carry.apr[(4*group+member)/8][(4*group+member)%8]));
          end
        end
        s2_ones[cand][group] <= ones;
      end
    end
  end

  // STAGE 3: HALF PRODUCTS, NEXT TWO LEVELS
  logic        [PRODUCT_W-1:0] s3_low        [HALF_K];
  logic        [PRODUCT_W-1:0] s3_high       [HALF_K];
  logic signed [   ONES_W-1:0] s3_ones       [HALF_K] [4];
  logic signed [   ONES_W-1:0] s3_total      [     4];
  logic                        s3_valid;
  logic                        s3_second;
  logic        [   HALF_K-1:0] s3_cand_valid;

  always_ff @(posedge clk) begin
    if (reset) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_second <= s2_second;
    s3_cand_valid <= s2_cand_valid;
    for (int cand = 0; cand < HALF_K; cand++) begin
      s3_low[cand]  <= PRODUCT_W'(s2_partial[cand][0]) + (PRODUCT_W'(s2_partial[cand][1]) << 16);
      s3_high[cand] <= PRODUCT_W'(s2_partial[cand][2]) + (PRODUCT_W'(s2_partial[cand][3]) << 16);
    end
    for (int group = 0; group < 4; group++) begin
      s3_total[group] <= s2_total[4*group] + s2_total[4*group+1] + s2_total[4*group+2]
          + s2_total[4*group+3];
      for (int cand = 0; cand < HALF_K; cand++) begin
        s3_ones[cand][group] <= s2_ones[cand][4*group] + s2_ones[cand][4*group+1]
            + s2_ones[cand][4*group+2] + s2_ones[cand][4*group+3];
      end
    end
  end

  // STAGE 4: FULL PRODUCT, LAST TWO LEVELS
  logic        [PRODUCT_W-1:0] s4_product    [HALF_K];
  logic signed [   ONES_W-1:0] s4_ones       [HALF_K];
  logic signed [   ONES_W-1:0] s4_total;
  logic                        s4_valid;
  logic                        s4_second;
  logic        [   HALF_K-1:0] s4_cand_valid;
  carry_t                      s4_carry;

  always_ff @(posedge clk) begin
    if (reset) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    s4_second <= s3_second;
    s4_cand_valid <= s3_cand_valid;
    if (s3_valid && s3_second) s4_carry <= s2_carry;
    s4_total <= s3_total[0] + s3_total[1] + s3_total[2] + s3_total[3];
    for (int cand = 0; cand < HALF_K; cand++) begin
      s4_product[cand] <= s3_low[cand] + (s3_high[cand] << 16);
      s4_ones[cand] <= s3_ones[cand][0] + s3_ones[cand][1] + s3_ones[cand][2] + s3_ones[cand][3];
    end
  end

  // STAGE 5: CUT OF P, Y
  logic        [   P_W-1:0] s5_penalty    [HALF_K];
  logic signed [   Y_W-1:0] s5_y          [HALF_K];
  logic                     s5_valid;
  logic                     s5_second;
  logic        [HALF_K-1:0] s5_cand_valid;

  always_ff @(posedge clk) begin
    if (reset) s5_valid <= 1'b0;
    else s5_valid <= s4_valid;
  end

  always_ff @(posedge clk) begin
    s5_second <= s4_second;
    s5_cand_valid <= s4_cand_valid;
    for (int cand = 0; cand < HALF_K; cand++) begin
      s5_y[cand] <= Y_W'(s4_total) - (Y_W'(s4_ones[cand]) <<< 1);
      if (s4_product[cand][PRODUCT_W-1:P_CAP_BIT] != '0) begin
        s5_penalty[cand] <= P_W'(1) << P_CAP_BIT;
      end else begin
        s5_penalty[cand] <= s4_product[cand][P_W-1:0];
      end
    end
  end

  // STAGE 6: SCORES AS SORT KEYS
  // The score of candidate c for bit i is H_c - 2^21 s_ci A_i with H_c = 2^21 Y_c - P_c. The a
  // priori term is the same for every candidate of a bit class, so the class maxima are those of
  // H_c, and the bit's own term is taken off after the difference. The keys of the first half wait
  // here for the second, and the stage is valid once both are in.
  logic   [1:0][HALF_K-1:0][KEY_W-1:0] s6_key;  // [half][candidate]
  logic                                s6_valid;
  carry_t                              s6_carry;

  always_ff @(posedge clk) begin
    if (reset) s6_valid <= 1'b0;
    else s6_valid <= s5_valid && s5_second;
  end

  always_ff @(posedge clk) begin
    if (s5_valid && s5_second) s6_carry <= s4_carry;
    if (s5_valid) begin
      for (int cand = 0; cand < HALF_K; cand++) begin
        logic signed [SCORE_W-1:0] neg_score;
        neg_score = SCORE_W'(s5_penalty[cand]) - (SCORE_W'(s5_y[cand]) <<< SCORE_SHIFT);
        // Ascending keys put the largest score first and the invalid candidates last.
        s6_key[s5_second][cand] <= {
          !s5_cand_valid[cand],
          !neg_score[SCORE_W-1],
          neg_score[SCORE_W-2:0],
          s5_second,
          HALF_INDEX_W'(cand)
        };
      end
    end
  end

  // STAGES 7 TO 12: SORT
  // The sideband waits beside the sort in registers that move on every second level, like those of
  // the arithmetic stages, instead of riding in the tag registers of all six levels.
  logic                                sort_valid;
  logic   [      MAX_K-1:0][KEY_W-1:0] sort_key;
  logic   [      MAX_K-1:0][KEY_W-1:0] sort_in;
  logic   [SORT_LEVELS-2:0]            sort_level_valid;  // RE at levels 1 to 5 of the sort
  carry_t                              s8_carry;
  carry_t                              s10_carry;
  carry_t                              sort_carry;
  logic                                unused_sort_tag;

  assign sort_in = s6_key;

  tgl_sort8 #(
      .KEY_W(KEY_W),
      .TAG_W(1)
  ) u_sort (
      .clk      (clk),
      .rst_n    (!reset),
      .in_valid (s6_valid),
      .in_tag   (1'b0),
      .in_key   (sort_in),
      .out_valid(sort_valid),
      .out_tag  (unused_sort_tag),
      .out_key  (sort_key)
  );

  always_ff @(posedge clk) begin
    if (reset) sort_level_valid <= '0;
    else sort_level_valid <= {sort_level_valid[SORT_LEVELS-3:0], s6_valid};
  end

  always_ff @(posedge clk) begin
    if (sort_level_valid[0]) s8_carry <= s6_carry;
    if (sort_level_valid[2]) s10_carry <= s8_carry;
    if (sort_level_valid[4]) sort_carry <= s10_carry;
  end

  // STAGE 13: LABELS IN SCORE ORDER
  logic                                 s12_valid;
  late_carry_t                          s12_carry;
  logic        [MAX_K-1:0]              s12_present;
  logic        [MAX_K-1:0][SCORE_W-1:0] s12_neg_score;
  logic        [ BITS-1:0][  MAX_K-1:0] s12_labels;  // [bit][rank]

  always_ff @(posedge clk) begin
    if (reset) s12_valid <= 1'b0;
    else s12_valid <= sort_valid;
  end

  always_ff @(posedge clk) begin
    if (sort_valid) begin
      s12_carry <= '{
          apr: sort_carry.apr,
          layers: sort_carry.layers,
          modulation: sort_carry.modulation,
          erased: sort_carry.erased
      };
    end
    for (int rank = 0; rank < MAX_K; rank++) begin
      logic [INDEX_W-1:0] cand;
      cand = sort_key[rank][INDEX_W-1:0];
      s12_present[rank]   <= !sort_key[rank][KEY_W-1];
      s12_neg_score[rank] <= {!sort_key[rank][KEY_W-2], sort_key[rank][KEY_W-3:INDEX_W]};
      for (int bit_index = 0; bit_index < BITS; bit_index++) begin
        s12_labels[bit_index][rank] <= sort_carry.bits[cand][bit_index];
      end
    end
  end

  // STAGE 14: BEST CANDIDATE OF EACH BIT CLASS
  // Only the rank of each class's best candidate is registered, and its score is looked up from
  // the eight sorted scores in the next stage, to avoid registering 128 copies of 43-bit scores.
  logic                          s13_valid;
  logic [MAX_K-1:0][SCORE_W-1:0] s13_neg_score;
  logic [ BITS-1:0]              s13_has0;
  logic [ BITS-1:0]              s13_has1;
  logic [ BITS-1:0][INDEX_W-1:0] s13_rank0;
  logic [ BITS-1:0][INDEX_W-1:0] s13_rank1;

  always_ff @(posedge clk) begin
    if (reset) s13_valid <= 1'b0;
    else s13_valid <= s12_valid;
  end

  always_ff @(posedge clk) begin
    s13_neg_score <= s12_neg_score;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      logic [  MAX_K-1:0] zero_mask;
      logic [  MAX_K-1:0] one_mask;
      logic [INDEX_W-1:0] zero_rank;
      logic [INDEX_W-1:0] one_rank;
      zero_mask = s12_present & ~s12_labels[bit_index];
      one_mask  = s12_present & s12_labels[bit_index];
      zero_rank = '0;
      one_rank  = '0;
      for (int rank = MAX_K - 1; rank >= 0; rank--) begin
        if (zero_mask[rank]) zero_rank = INDEX_W'(rank);
        if (one_mask[rank]) one_rank = INDEX_W'(rank);
      end
      s13_has0[bit_index]  <= zero_mask != '0;
      s13_has1[bit_index]  <= one_mask != '0;
      s13_rank0[bit_index] <= zero_rank;
      s13_rank1[bit_index] <= one_rank;
    end
  end

  // STAGE 15: CLASS DIFFERENCE
  // Bits of the difference below 2^21 cannot move the rounding at 2^22, so they are not registered.
  // The difference of a bit without both classes is never used. The a priori values come straight
  // from stage 13, whose register holds them for two cycles.
  logic                               s14_valid;
  late_carry_t                        s14_carry;
  logic        [BITS-1:0]             s14_has0;
  logic        [BITS-1:0]             s14_has1;
  logic        [BITS-1:0][HALF_W-1:0] s14_half;

  always_ff @(posedge clk) begin
    if (reset) s14_valid <= 1'b0;
    else s14_valid <= s13_valid;
  end

  always_ff @(posedge clk) begin
    if (s13_valid) s14_carry <= s12_carry;
    s14_has0 <= s13_has0;
    s14_has1 <= s13_has1;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      logic signed [DIFF_W-1:0] diff;
      diff = DIFF_W'($signed(s13_neg_score[s13_rank1[bit_index]])) -
          DIFF_W'($signed(s13_neg_score[s13_rank0[bit_index]]));
      s14_half[bit_index] <= HALF_W'(diff >>> HALF_SHIFT);
    end
  end

  // STAGE 16: ROUNDING, OWN A PRIORI TERM
  // The rounding bias of 2^21 is a carry into bit 0 of the registered difference. rnd(x - 2^22 A, 22)
  // is rnd(x, 22) - A because the rounding is a floor after the bias.
  logic                              s15_valid;
  shape_t                            s15_shape;
  logic   [BITS-1:0]                 s15_has0;
  logic   [BITS-1:0]                 s15_has1;
  logic   [BITS-1:0][LLR_WIDE_W-1:0] s15_value;

  always_ff @(posedge clk) begin
    if (reset) s15_valid <= 1'b0;
    else s15_valid <= s14_valid;
  end

  always_ff @(posedge clk) begin
    s15_shape <= '{
        layers: s14_carry.layers,
        modulation: s14_carry.modulation,
        erased: s14_carry.erased
    };
    s15_has0 <= s14_has0;
    s15_has1 <= s14_has1;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        logic        [   HALF_W-1:0] biased;
        logic signed [ROUNDED_W-1:0] rounded;
        int                          flat;
        flat = 8 * layer + bit_index;
        biased = s14_half[flat] + 1'b1;
        rounded = ROUNDED_W'(biased >> 1);
        s15_value[flat] <= LLR_WIDE_W'(rounded) - LLR_WIDE_W'(apr_t'(s14_carry.apr[layer][bit_index]));
      end
    end
  end

  // STAGE 17: CLAMP
  always_ff @(posedge clk) begin
    if (reset) out_valid <= 1'b0;
    else out_valid <= s15_valid;
  end

  always_ff @(posedge clk) begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        logic signed [LLR_WIDE_W-1:0] value;
        logic        [     LLR_W-1:0] llr;
        int                           flat;
        flat  = 8 * layer + bit_index;
        value = $signed(s15_value[flat]);
        if (s15_has0[flat] && s15_has1[flat]) begin
          if (value > LLR_WIDE_W'(LLR_CLAMP)) llr = LLR_W'(LLR_CLAMP);
          else if (value < -LLR_WIDE_W'(LLR_CLAMP)) llr = LLR_W'(-LLR_CLAMP);
          else llr = LLR_W'(value);
        end else if (s15_has0[flat]) begin
          llr = LLR_W'(LLR_CLAMP);
        end else if (s15_has1[flat]) begin
          llr = LLR_W'(-LLR_CLAMP);
        end else begin
          llr = '0;
        end
        if (s15_shape.erased || (LAYER_W'(layer) >= s15_shape.layers)
            || (bit_index >= bits_per_symbol(
                s15_shape.modulation
            ))) begin
          llr = '0;
        end
        out_llr[layer][bit_index] <= llr;
      end
    end
  end

endmodule
