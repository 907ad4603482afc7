// Rotation of each RE into the scaled lattice and its initial SIC centers.
module tgl_rot
  import tgl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          tgl_ctl_if.unit        ctl,
          tgl_re_if.sink         re,
          tgl_rot_ld_if.consumer rot_ld,
          tgl_ctr_if.source      ctr
);

  // SIZES AND WIDTHS
  localparam int ENTRIES = 2;
  localparam int ROWS = MAX_LAYERS;
  localparam int PAIRS = ROWS / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int ROW_W = $clog2(ROWS);
  localparam int DIMS_PER_PAIR = 4;
  localparam int CWORD_W = 2 * DATA_W;
  localparam int PROD_W = 2 * DATA_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int SUM8_W = TERM_W + 1;
  localparam int SUM2_W = SUM8_W + 2;
  localparam int ACC_W = TERM_W + $clog2(MAX_PORTS);
  localparam int GMOD_FRAC = 13;
  localparam int SCALED_W = ACC_W + GMOD_W + 1;
  localparam int SCALE_SHIFT = Q_FRAC + H_FRAC + GMOD_FRAC - CTR_FRAC;
  localparam int TRIM_W = SCALED_W - SCALE_SHIFT;
  localparam int YHAT_SUM_W = TRIM_W + 1;
  localparam int CPROD_W = DATA_W + RECIP_W + 1;
  localparam int CROUND_W = CPROD_W - RECIP_FRAC;
  localparam int PIPE_DEPTH = 12;

  if (ROT_LAT != PIPE_DEPTH) begin : g_latency_error
    $error("tgl_rot: pipeline depth %0d differs from ROT_LAT %0d", PIPE_DEPTH, ROT_LAT);
  end

  typedef logic signed [DATA_W-1:0] word_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [MAX_PORTS-1:0][CWORD_W-1:0] qrow_t;

  // Per-pair pipeline tag
  typedef struct packed {
    logic [PAIR_W-1:0] pair;
    logic              entry;
  } tag_t;

  logic datapath_reset;
  assign datapath_reset = !rst_n || ctl.dp_reset;

  // SATURATION
  function automatic word_t sat_yhat(input logic signed [YHAT_SUM_W-1:0] value);
    if (value > YHAT_SUM_W'(signed'(32'sd32767))) return word_t'(16'sh7fff);
    if (value < YHAT_SUM_W'(signed'(-32'sd32768))) return word_t'(16'sh8000);
    return value[DATA_W-1:0];
  endfunction

  function automatic word_t sat_center(input logic signed [CROUND_W-1:0] value);
    if (value > CROUND_W'(signed'(32'sd32767))) return word_t'(16'sh7fff);
    if (value < CROUND_W'(signed'(-32'sd32768))) return word_t'(16'sh8000);
    return value[DATA_W-1:0];
  endfunction

  // CONSUMER CACHE
  // Each entry is its own register file, because the products read two full rows a cycle.
  qrow_t                               entry_even [ENTRIES];
  qrow_t                               entry_odd  [ENTRIES];
  logic  [MAX_LEVELS-1:0][ DATA_W-1:0] entry_disp [ENTRIES];
  logic  [      ROWS-1:0][RECIP_W-1:0] entry_recip[ENTRIES];
  logic  [    PAIR_W-1:0]              issue_pair;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_cache
    qrow_t                               qrow  [ROWS];
    logic  [MAX_LEVELS-1:0][ DATA_W-1:0] disp;
    logic  [      ROWS-1:0][RECIP_W-1:0] recip;

    always_ff @(posedge clk) begin
      if (rot_ld.valid && rot_ld.entry == 1'(e)) begin
        if (rot_ld.beat < 4'(ROWS)) begin
          qrow[rot_ld.beat[ROW_W-1:0]] <= rot_ld.data[MAX_PORTS*CWORD_W-1:0];
        end else if (rot_ld.beat == 4'(ROT_BEATS - 1)) begin
          disp  <= rot_ld.data[MAX_LEVELS*DATA_W-1:0];
          recip <= rot_ld.data[MAX_LEVELS*DATA_W+:ROWS*RECIP_W];
        end
      end
    end

    assign entry_even[e]  = qrow[{issue_pair, 1'b0}];
    assign entry_odd[e]   = qrow[{issue_pair, 1'b1}];
    assign entry_disp[e]  = disp;
    assign entry_recip[e] = recip;
  end

  // INPUT CAPTURE
  logic [MAX_PORTS-1:0][CWORD_W-1:0] y_held;
  logic                              entry_held;
  logic [   GMOD_W-1:0]              gain_held;

  always_ff @(posedge clk) begin
    if (re.valid) begin
      for (int k = 0; k < MAX_PORTS; k++) begin
        y_held[k] <= (PORT_W'(k) < re.sb.ports) ? re.y[k] : '0;
      end
      entry_held <= re.sb.entry;
      gain_held  <= g_mod(re.sb.modulation);
    end
  end

  // Pairs issue top rows first, one pair a cycle.
  tag_t issue_tag;
  logic issue_valid;

  always_ff @(posedge clk) begin
    if (datapath_reset) begin
      issue_valid <= 1'b0;
      issue_pair  <= '0;
    end else if (re.valid) begin
      issue_valid <= 1'b1;
      issue_pair  <= PAIR_W'(PAIRS - 1);
    end else if (issue_valid) begin
      issue_valid <= issue_pair != '0;
      issue_pair  <= issue_pair - 1'b1;
    end
  end

  assign issue_tag.pair  = issue_pair;
  assign issue_tag.entry = entry_held;

  // TAG PIPELINE
  localparam int STAGES = 7;
  logic [  STAGES:1] stage_valid;
  tag_t              stage_tag   [1:STAGES];
  logic [GMOD_W-1:0] stage_gain  [     1:4];

  always_ff @(posedge clk) begin
    if (datapath_reset) begin
      stage_valid <= '0;
    end else begin
      stage_valid[1] <= issue_valid;
      for (int s = 2; s <= STAGES; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[1]  <= issue_tag;
    stage_gain[1] <= gain_held;
    for (int s = 2; s <= STAGES; s++) stage_tag[s] <= stage_tag[s-1];
    for (int s = 2; s <= 4; s++) stage_gain[s] <= stage_gain[s-1];
  end

  // STAGE 1: COMPLEX PRODUCTS
  qrow_t issue_q[2];
  assign issue_q[0] = entry_even[issue_tag.entry];
  assign issue_q[1] = entry_odd[issue_tag.entry];

  prod_t prod_ii[2][MAX_PORTS];  // Re q * Re y
  prod_t prod_qq[2][MAX_PORTS];  // Im q * Im y
  prod_t prod_iq[2][MAX_PORTS];  // Re q * Im y
  prod_t prod_qi[2][MAX_PORTS];  // Im q * Re y

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < MAX_PORTS; k++) begin
        prod_ii[r][k] <= word_t'(issue_q[r][k][DATA_W-1:0]) * word_t'(y_held[k][DATA_W-1:0]);
        prod_qq[r][k] <= word_t'(issue_q[r][k][CWORD_W-1:DATA_W]) * word_t'(y_held[k][CWORD_W-1:DATA_W]);
        prod_iq[r][k] <= word_t'(issue_q[r][k][DATA_W-1:0]) * word_t'(y_held[k][CWORD_W-1:DATA_W]);
        prod_qi[r][k] <= word_t'(issue_q[r][k][CWORD_W-1:DATA_W]) * word_t'(y_held[k][DATA_W-1:0]);
      end
    end
  end

  // STAGE 2: PORT PAIRS
  // Index 2r is the I part and 2r+1 the Q part of row r of the pair.
  logic signed [SUM8_W-1:0] sum8[DIMS_PER_PAIR][MAX_PORTS/2];

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < MAX_PORTS / 2; k++) begin
        sum8[2*r][k] <= SUM8_W'(prod_ii[r][2*k]) - SUM8_W'(prod_qq[r][2*k])
                      + SUM8_W'(prod_ii[r][2*k+1]) - SUM8_W'(prod_qq[r][2*k+1]);
        sum8[2*r+1][k] <= SUM8_W'(prod_iq[r][2*k]) + SUM8_W'(prod_qi[r][2*k])
                        + SUM8_W'(prod_iq[r][2*k+1]) + SUM8_W'(prod_qi[r][2*k+1]);
      end
    end
  end

  // STAGE 3: EIGHT TO TWO
  logic signed [SUM2_W-1:0] sum2[DIMS_PER_PAIR][2];

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIMS_PER_PAIR; d++) begin
      for (int h = 0; h < 2; h++) begin
        sum2[d][h] <= SUM2_W'(sum8[d][4*h]) + SUM2_W'(sum8[d][4*h+1])
                    + SUM2_W'(sum8[d][4*h+2]) + SUM2_W'(sum8[d][4*h+3]);
      end
    end
  end

  // STAGE 4: ACCUMULATOR
  logic signed [ACC_W-1:0] acc[DIMS_PER_PAIR];

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIMS_PER_PAIR; d++) begin
      acc[d] <= ACC_W'(sum2[d][0]) + ACC_W'(sum2[d][1]);
    end
  end

  // STAGE 5: CONSTELLATION GAIN
  logic signed [SCALED_W-1:0] scaled[DIMS_PER_PAIR];

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIMS_PER_PAIR; d++) begin
      scaled[d] <= SCALED_W'(acc[d]) * SCALED_W'(signed'({1'b0, stage_gain[4]}));
    end
  end

  // STAGE 6: ROUNDING AND HALF DISPLACEMENT
  // The rounding bit enters the displacement add as a carry.
  logic  [MAX_LEVELS-1:0][DATA_W-1:0] disp_read;
  word_t                              yhat      [DIMS_PER_PAIR];

  assign disp_read = entry_disp[stage_tag[5].entry];

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIMS_PER_PAIR; d++) begin
      yhat[d] <= sat_yhat(YHAT_SUM_W'(signed'(scaled[d][SCALED_W-1:SCALE_SHIFT]))
          + YHAT_SUM_W'(word_t'(disp_read[DIMS_PER_PAIR*stage_tag[5].pair+d]) >>> 1)
          + YHAT_SUM_W'(signed'({1'b0, scaled[d][SCALE_SHIFT-1]})));
    end
  end

  // STAGE 7: RECIPROCAL OF THE DIAGONAL
  logic [ROWS-1:0][RECIP_W-1:0] recip_read;
  logic signed [CPROD_W-1:0]    center_prod[DIMS_PER_PAIR];

  assign recip_read = entry_recip[stage_tag[6].entry];

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIMS_PER_PAIR; d++) begin
      center_prod[d] <= CPROD_W'(yhat[d])
          * CPROD_W'(signed'({1'b0, recip_read[2*stage_tag[6].pair+ROW_W'(d/2)]}));
    end
  end

  // STAGE 8: CENTERS
  logic        [MAX_LEVELS-1:0][DATA_W-1:0] center_held;
  logic signed [   CPROD_W-1:0]             center_bias;

  assign center_bias = CPROD_W'(1) <<< (RECIP_FRAC - 1);

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      for (int d = 0; d < DIMS_PER_PAIR; d++) begin
        center_held[DIMS_PER_PAIR*stage_tag[7].pair+d] <=
            sat_center(CROUND_W'((center_prod[d] + center_bias) >>> RECIP_FRAC));
      end
    end
  end

  // SIDEBAND DELAY
  logic   [PIPE_DEPTH-1:0] valid_line;
  re_sb_t                  sb_line    [PIPE_DEPTH];

  always_ff @(posedge clk) begin
    if (datapath_reset) valid_line <= '0;
    else valid_line <= {valid_line[PIPE_DEPTH-2:0], re.valid};
  end

  always_ff @(posedge clk) begin
    sb_line[0] <= re.sb;
    for (int s = 1; s < PIPE_DEPTH; s++) sb_line[s] <= sb_line[s-1];
  end

  // OUTPUT
  assign ctr.valid  = valid_line[PIPE_DEPTH-1];
  assign ctr.sb     = sb_line[PIPE_DEPTH-1];
  assign ctr.center = center_held;

endmodule
