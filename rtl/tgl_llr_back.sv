// Back-transform x = T z of the candidates and their amplitude levels 2x - 1.
module tgl_llr_back
  import tgl_pkg::*;
#(
    parameter int CANDS = CAND_PER_BEAT,
    parameter int AMP_W = $clog2(MAX_LEVELS * T_MAX * (1 << (Z_W - 1)) + 1) + 2,  // 2x - 1
    parameter int ROWS = MAX_LEVELS,  // rows of T, one level of x each
    parameter int COLUMNS = MAX_LEVELS,  // columns of T, one lattice integer each
    parameter int LD_BEAT_W = LLR_LD_BEAT_W
) (
    input  logic                                            clk,
    input  logic                                            ld_valid,
    input  logic                                            ld_entry,
    input  logic [LD_BEAT_W-1:0]                            ld_beat,
    input  logic [   PREP_W-1:0]                            ld_data,
    input  logic                                            in_entry,
    input  logic [  LAYER_W-1:0]                            in_layers,
    input  logic [    CANDS-1:0][MAX_LEVELS-1:0][  Z_W-1:0] in_z,
    output logic [    CANDS-1:0][      ROWS-1:0][AMP_W-1:0] amp
);

  // SIZES AND WIDTHS
  localparam int ENTRIES = 2;
  localparam int ROW_BITS = MAX_LEVELS * T_W;
  localparam int ROWS_PER_BEAT = PREP_W / ROW_BITS;
  localparam int ROW_BEATS = ROWS / ROWS_PER_BEAT;
  localparam int GROUPS = COLUMNS / 4;
  localparam int PROD_MAX = T_MAX * (1 << (Z_W - 1));  // |T z| at z = -128
  localparam int PROD_W = $clog2(PROD_MAX + 1) + 1;
  localparam int PART_W = $clog2(4 * PROD_MAX + 1) + 1;
  localparam int SUM_W = $clog2(COLUMNS * PROD_MAX + 1) + 1;

  typedef logic [COLUMNS-1:0][T_W-1:0] trow_t;

  if (ROWS > MAX_LEVELS || ROWS % ROWS_PER_BEAT != 0 || ROW_BEATS >= LLR_LD_BEATS_LR) begin : g_rows_error
    $error("tgl_llr_back: %0d rows do not fill whole load beats", ROWS);
  end

  if (COLUMNS > MAX_LEVELS || COLUMNS % 4 != 0) begin : g_columns_error
    $error("tgl_llr_back: %0d columns do not split into groups of four", COLUMNS);
  end

  if (AMP_W < SUM_W + 1) begin : g_amp_error
    $error("tgl_llr_back: %0d amplitude bits cannot hold 2x - 1 of %0d bits", AMP_W, SUM_W);
  end

  // T CACHE
  // Every row is read each cycle by both candidates, so the entries sit in flops.
  trow_t [ROWS-1:0] entry_t[ENTRIES];
  trow_t [ROWS-1:0] t_read;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_cache
    trow_t [ROWS-1:0] t_row;

    always_ff @(posedge clk) begin
      for (int b = 1; b <= ROW_BEATS; b++) begin
        if (ld_valid && ld_entry == 1'(e) && ld_beat == LD_BEAT_W'(b)) begin
          for (int i = 0; i < ROWS_PER_BEAT; i++) begin
            t_row[ROWS_PER_BEAT*(b-1)+i] <= ld_data[ROW_BITS*i+:COLUMNS*T_W];
          end
        end
      end
    end

    assign entry_t[e] = t_row;
  end

  assign t_read = entry_t[in_entry];

  // STAGE 1: PRODUCTS
  // Levels of unused layers carry no lattice integer, so their columns of T are dropped.
  logic signed [PROD_W-1:0] prod[CANDS][ROWS][COLUMNS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int i = 0; i < ROWS; i++) begin
        for (int j = 0; j < COLUMNS; j++) begin
          if (LAYER_W'(j / 2) < in_layers) begin
            prod[c][i][j] <= PROD_W'(signed'(t_read[i][j])) * PROD_W'(signed'(in_z[c][j]));
          end else begin
            prod[c][i][j] <= '0;
          end
        end
      end
    end
  end

  // STAGE 2: SIXTEEN TO FOUR
  logic signed [PART_W-1:0] part[CANDS][ROWS][GROUPS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int i = 0; i < ROWS; i++) begin
        for (int g = 0; g < GROUPS; g++) begin
          part[c][i][g] <= PART_W'(prod[c][i][4*g]) + PART_W'(prod[c][i][4*g+1])
                         + PART_W'(prod[c][i][4*g+2]) + PART_W'(prod[c][i][4*g+3]);
        end
      end
    end
  end

  // STAGE 3: LEVELS
  // The -1 of 2x - 1 is a constant operand of the same adder tree.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDS; c++) begin
      for (int i = 0; i < ROWS; i++) begin
        logic [AMP_W-1:0] sum;
        sum = '0;
        for (int g = 0; g < GROUPS; g++) sum = sum + AMP_W'(part[c][i][g]);
        amp[c][i] <= (sum <<< 1) - AMP_W'(1);
      end
    end
  end

endmodule
