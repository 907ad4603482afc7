// Rotation of each RE into the scaled lattice and its initial SIC centers.
module tgl_rot
  import tgl_pkg::*;
#(
    parameter int ROWS = MAX_LEVELS,  // real rows of Q, one center each
    parameter int ROWS_PER_GROUP = 4  // row datapaths
) (
    input logic                  clk,
    input logic                  rst_n,
          tgl_ctl_if.unit        ctl,
          tgl_re_if.sink         re,
          tgl_rot_ld_if.consumer rot_ld,
          tgl_ctr_if.source      ctr
);

  // SIZES AND WIDTHS
  localparam int ENTRIES = 2;
  localparam int ROW_W = $clog2(ROWS);
  localparam int COLUMNS = 2 * MAX_PORTS;
  localparam int GROUPS = ROWS / ROWS_PER_GROUP;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int QUADS = COLUMNS / 4;  // groups of four products per row
  localparam int CWORD_W = 2 * DATA_W;
  localparam int PROD_W = 2 * DATA_W;
  localparam int SUM4_W = PROD_W + 2;
  localparam int SUM16_W = SUM4_W + 2;
  localparam int ACC_W = SUM16_W + 1;
  localparam int GMOD_FRAC = 13;
  localparam int SCALED_W = ACC_W + GMOD_W + 1;
  localparam int SCALE_SHIFT = Q_FRAC + H_FRAC + GMOD_FRAC - CTR_FRAC;
  localparam int TRIM_W = SCALED_W - SCALE_SHIFT;
  localparam int YHAT_SUM_W = TRIM_W + 1;
  localparam int CPROD_W = DATA_W + RECIP_W + 1;
  localparam int CROUND_W = CPROD_W - RECIP_FRAC;
  localparam int BEAT_W = $clog2(ROT_BEATS);
  localparam int PIPE_DEPTH = 12;

  if (ROT_LAT != PIPE_DEPTH) begin : g_latency_error
    $error("tgl_rot: pipeline depth %0d differs from ROT_LAT %0d", PIPE_DEPTH, ROT_LAT);
  end

  if (ROWS > MAX_LEVELS || GROUPS < 2 || GROUPS * ROWS_PER_GROUP != ROWS) begin : g_rows_error
    $error("tgl_rot: %0d rows do not split into groups of %0d", ROWS, ROWS_PER_GROUP);
  end

  typedef logic signed [DATA_W-1:0] word_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [COLUMNS-1:0][DATA_W-1:0] qrow_t;

  // Per-group pipeline tag
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               entry;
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

  function automatic logic [ROW_W-1:0] row_index(input logic [GROUP_W-1:0] group, input int lane);
    return ROW_W'(int'(group) * ROWS_PER_GROUP + lane);
  endfunction

  // CONSUMER CACHE
  // Each entry is its own register file, because the products read four full rows a cycle. The
  // rows are a packed array so that synthesis keeps them in flops rather than a memory.
  qrow_t [ROWS_PER_GROUP-1:0]              entry_rows  [ENTRIES];
  logic  [          ROWS-1:0][ DATA_W-1:0] entry_disp  [ENTRIES];
  logic  [          ROWS-1:0][RECIP_W-1:0] entry_recip [ENTRIES];
  logic  [       GROUP_W-1:0]              issue_group;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_cache
    qrow_t [ROWS-1:0] qrow;
    logic [ROWS-1:0][DATA_W-1:0] disp;
    logic [ROWS-1:0][RECIP_W-1:0] recip;

    always_ff @(posedge clk) begin
      if (rot_ld.valid && rot_ld.entry == 1'(e)) begin
        if (rot_ld.beat < BEAT_W'(ROWS)) begin
          qrow[rot_ld.beat[ROW_W-1:0]] <= rot_ld.data[COLUMNS*DATA_W-1:0];
        end else if (rot_ld.beat == BEAT_W'(ROT_BEAT_RECIP)) begin
          recip <= rot_ld.data[ROWS*RECIP_W-1:0];
        end else if (rot_ld.beat == BEAT_W'(ROT_BEAT_DISP)) begin
          disp <= rot_ld.data[ROWS*DATA_W-1:0];
        end
      end
    end

    for (genvar r = 0; r < ROWS_PER_GROUP; r++) begin : g_read
      assign entry_rows[e][r] = qrow[row_index(issue_group, r)];
    end

    assign entry_disp[e]  = disp;
    assign entry_recip[e] = recip;
  end

  // INPUT CAPTURE
  // Real vector u, Re y_k at 2k and Im y_k at 2k+1, with unused ports zero.
  logic [COLUMNS-1:0][DATA_W-1:0] u_held;
  logic                           entry_held;
  logic [ GMOD_W-1:0]             gain_held;

  always_ff @(posedge clk) begin
    if (re.valid) begin
      for (int k = 0; k < MAX_PORTS; k++) begin
        u_held[2*k]   <= (PORT_W'(k) < re.sb.ports) ? re.y[k][DATA_W-1:0] : '0;
        u_held[2*k+1] <= (PORT_W'(k) < re.sb.ports) ? re.y[k][CWORD_W-1:DATA_W] : '0;
      end
      entry_held <= re.sb.entry;
      gain_held  <= g_mod(re.sb.modulation);
    end
  end

  // Row groups issue top rows first, one group a cycle.
  tag_t issue_tag;
  logic issue_valid;

  always_ff @(posedge clk) begin
    if (datapath_reset) begin
      issue_valid <= 1'b0;
      issue_group <= '0;
    end else if (re.valid) begin
      issue_valid <= 1'b1;
      issue_group <= GROUP_W'(GROUPS - 1);
    end else if (issue_valid) begin
      issue_valid <= issue_group != '0;
      issue_group <= issue_group - 1'b1;
    end
  end

  assign issue_tag.group = issue_group;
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

  // STAGE 1: PRODUCTS
  qrow_t [ROWS_PER_GROUP-1:0] issue_rows;
  prod_t                      prod       [ROWS_PER_GROUP][COLUMNS];

  assign issue_rows = entry_rows[issue_tag.entry];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int m = 0; m < COLUMNS; m++) begin
        prod[r][m] <= word_t'(issue_rows[r][m]) * word_t'(u_held[m]);
      end
    end
  end

  // STAGE 2: FOUR TO ONE
  logic signed [SUM4_W-1:0] sum4[ROWS_PER_GROUP][QUADS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int q = 0; q < QUADS; q++) begin
        sum4[r][q] <= SUM4_W'(prod[r][4*q]) + SUM4_W'(prod[r][4*q+1])
                    + SUM4_W'(prod[r][4*q+2]) + SUM4_W'(prod[r][4*q+3]);
      end
    end
  end

  // STAGE 3: EIGHT TO TWO
  logic signed [SUM16_W-1:0] sum16[ROWS_PER_GROUP][2];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int h = 0; h < 2; h++) begin
        sum16[r][h] <= SUM16_W'(sum4[r][4*h]) + SUM16_W'(sum4[r][4*h+1])
                     + SUM16_W'(sum4[r][4*h+2]) + SUM16_W'(sum4[r][4*h+3]);
      end
    end
  end

  // STAGE 4: ACCUMULATOR
  logic signed [ACC_W-1:0] acc[ROWS_PER_GROUP];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      acc[r] <= ACC_W'(sum16[r][0]) + ACC_W'(sum16[r][1]);
    end
  end

  // STAGE 5: CONSTELLATION GAIN
  logic signed [SCALED_W-1:0] scaled[ROWS_PER_GROUP];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      scaled[r] <= SCALED_W'(acc[r]) * SCALED_W'(signed'({1'b0, stage_gain[4]}));
    end
  end

  // STAGE 6: ROUNDING AND HALF DISPLACEMENT
  // The rounding bit enters the displacement add as a carry.
  logic  [ROWS-1:0][DATA_W-1:0] disp_read;
  word_t                        yhat      [ROWS_PER_GROUP];

  assign disp_read = entry_disp[stage_tag[5].entry];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      yhat[r] <= sat_yhat(
          YHAT_SUM_W'(signed'(scaled[r][SCALED_W-1:SCALE_SHIFT]))
          + YHAT_SUM_W'(word_t'(disp_read[row_index(
              stage_tag[5].group,
              r)]) >>> 1) + YHAT_SUM_W'(signed'({1'b0, scaled[r][SCALE_SHIFT-1]}))
      );
    end
  end

  // STAGE 7: RECIPROCAL OF THE DIAGONAL
  logic        [   ROWS-1:0][RECIP_W-1:0] recip_read;
  logic signed [CPROD_W-1:0]              center_prod[ROWS_PER_GROUP];

  assign recip_read = entry_recip[stage_tag[6].entry];

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      center_prod[r] <= CPROD_W'(yhat[r]) *
          CPROD_W'(signed'({1'b0, recip_read[row_index(stage_tag[6].group, r)]}));
    end
  end

  // STAGE 8: CENTERS
  logic        [   ROWS-1:0][DATA_W-1:0] center_held;
  logic signed [CPROD_W-1:0]             center_bias;

  assign center_bias = CPROD_W'(1) <<< (RECIP_FRAC - 1);

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        center_held[row_index(stage_tag[7].group, r)] <=
            sat_center(CROUND_W'((center_prod[r] + center_bias) >>> RECIP_FRAC));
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
  assign ctr.center = (MAX_LEVELS * DATA_W)'(center_held);

endmodule
