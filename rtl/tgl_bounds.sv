// Lattice bounds per level from the reduced T^-1, inserted into the context beats after T 7.
module tgl_bounds
  import tgl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          tgl_ctl_if.unit    ctl,
          tgl_prep_if.sink   prep_in,
          tgl_prep_if.source prep_out
);

  localparam int ROWS = PREP_W / (MAX_LEVELS * T_W);  // rows of T^-1 per beat
  localparam int BLOCK_W = $clog2(PREP_T_BEATS);
  localparam int OMEGA_END = int'(omega_max(MOD_QAM256));  // largest |wmin| or |wmax|
  localparam int TERM_MAX = T_MAX * OMEGA_END;
  localparam int TERM_W = $clog2(TERM_MAX + 1) + 1;
  localparam int QUAD_W = $clog2(4 * TERM_MAX + 1) + 1;  // sum of 4 terms
  localparam int SUM_W = $clog2(MAX_LEVELS * TERM_MAX + 1) + 1;  // exact row sum
  localparam logic signed [SUM_W-1:0] SUM_FLOOR = -SUM_W'(Z_MAX);
  localparam logic signed [SUM_W-1:0] SUM_CEILING = SUM_W'(Z_MAX);

  if (ROWS * PREP_T_BEATS != MAX_LEVELS) begin : g_rows_error
    $error("tgl_bounds: %0d beats of %0d rows do not hold T^-1", PREP_T_BEATS, ROWS);
  end

  // OUTPUT REGISTER
  logic                     out_valid;
  logic                     out_last;
  prep_kind_e               out_kind;
  logic        [       3:0] out_index;
  mat_hdr_t                 out_hdr;
  lll_status_t              out_status;
  logic        [PREP_W-1:0] out_data;
  logic                     insert_pending;
  logic                     out_fresh;  // loaded from the input in the last cycle
  logic                     out_free;
  logic                     take_in;
  logic                     take_bounds;
  logic        [PREP_W-1:0] bounds_data;

  assign out_free = !out_valid || prep_out.ready;
  assign prep_in.ready = rst_n && !ctl.dp_reset && out_free && !insert_pending;
  assign take_in = prep_in.valid && prep_in.ready;
  assign take_bounds = insert_pending && out_free;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      out_valid <= 1'b0;
      out_fresh <= 1'b0;
      insert_pending <= 1'b0;
    end else begin
      out_fresh <= take_in;
      if (take_in || take_bounds) out_valid <= 1'b1;
      else if (prep_out.ready) out_valid <= 1'b0;
      if (take_in && prep_in.kind == PREP_T && prep_in.index == 4'(PREP_T_BEATS - 1))
        insert_pending <= 1'b1;
      else if (take_bounds) insert_pending <= 1'b0;
    end
  end

  // The inserted beat keeps the header and status of the T 7 beat before it.
  always_ff @(posedge clk) begin
    if (take_in) begin
      out_last   <= prep_in.last;
      out_kind   <= prep_in.kind;
      out_index  <= prep_in.index;
      out_hdr    <= prep_in.hdr;
      out_status <= prep_in.status;
      out_data   <= prep_in.data;
    end else if (take_bounds) begin
      out_last  <= 1'b0;
      out_kind  <= PREP_BOUNDS;
      out_index <= '0;
      out_data  <= bounds_data;
    end
  end

  assign prep_out.valid  = out_valid;
  assign prep_out.last   = out_last;
  assign prep_out.kind   = out_kind;
  assign prep_out.index  = out_index;
  assign prep_out.hdr    = out_hdr;
  assign prep_out.status = out_status;
  assign prep_out.data   = out_data;

  // TERMS
  // Each T^-1 entry is scaled by the end of the constellation that minimizes or maximizes it.
  // Entries of columns at or above n count as zero.
  function automatic logic signed [TERM_W-1:0] scale(input logic signed [T_W-1:0] entry,
                                                     input logic signed [Z_W-1:0] factor);
    logic signed [TERM_W-1:0] wide;
    wide = TERM_W'(entry);
    case (factor)
      -8'sd7:  return wide - (wide <<< 3);
      -8'sd3:  return -(wide + (wide <<< 1));
      -8'sd1:  return -wide;
      8'sd1:   return wide;
      8'sd2:   return wide <<< 1;
      8'sd4:   return wide <<< 2;
      8'sd8:   return wide <<< 3;
      default: return '0;
    endcase
  endfunction

  logic                      term_valid;
  logic        [BLOCK_W-1:0] term_block;
  logic signed [    Z_W-1:0] term_wmin;
  logic signed [    Z_W-1:0] term_wmax;
  logic        [        3:0] term_layers;
  logic signed [ TERM_W-1:0] term_low    [ROWS][MAX_LEVELS];
  logic signed [ TERM_W-1:0] term_high   [ROWS][MAX_LEVELS];
  logic signed [    Z_W-1:0] out_wmin;
  logic signed [    Z_W-1:0] out_wmax;
  logic                      out_tinv;

  // The terms are taken from the output register, so no input port drives the multiples.
  assign out_wmin = omega_min(out_hdr.modulation);
  assign out_wmax = omega_max(out_hdr.modulation);
  assign out_tinv = out_fresh && out_kind == PREP_TINV;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) term_valid <= 1'b0;
    else term_valid <= out_tinv;
  end

  always_ff @(posedge clk) begin
    if (out_tinv) begin
      term_block  <= out_index[BLOCK_W-1:0];
      term_wmin   <= out_wmin;
      term_wmax   <= out_wmax;
      term_layers <= out_hdr.layers;
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < MAX_LEVELS; col++) begin
          logic signed [T_W-1:0] entry;
          entry = out_data[MAX_LEVELS*T_W*row+T_W*col+:T_W];
          if (col >= 2 * int'(out_hdr.layers)) entry = '0;
          term_low[row][col]  <= scale(entry, entry > 0 ? out_wmin : out_wmax);
          term_high[row][col] <= scale(entry, entry > 0 ? out_wmax : out_wmin);
        end
      end
    end
  end

  // PARTIAL SUMS
  logic                      quad_valid;
  logic        [BLOCK_W-1:0] quad_block;
  logic signed [    Z_W-1:0] quad_wmin;
  logic signed [    Z_W-1:0] quad_wmax;
  logic        [        3:0] quad_layers;
  logic signed [ QUAD_W-1:0] quad_low    [ROWS][4];
  logic signed [ QUAD_W-1:0] quad_high   [ROWS][4];

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) quad_valid <= 1'b0;
    else quad_valid <= term_valid;
  end

  always_ff @(posedge clk) begin
    if (term_valid) begin
      quad_block  <= term_block;
      quad_wmin   <= term_wmin;
      quad_wmax   <= term_wmax;
      quad_layers <= term_layers;
      for (int row = 0; row < ROWS; row++) begin
        for (int quad = 0; quad < 4; quad++) begin
          quad_low[row][quad] <= (QUAD_W'(term_low[row][4*quad]) + QUAD_W'(term_low[row][4*quad+1])) +
              (QUAD_W'(term_low[row][4*quad+2]) + QUAD_W'(term_low[row][4*quad+3]));
          quad_high[row][quad] <= (QUAD_W'(term_high[row][4*quad]) +
                                   QUAD_W'(term_high[row][4*quad+1])) +
              (QUAD_W'(term_high[row][4*quad+2]) + QUAD_W'(term_high[row][4*quad+3]));
        end
      end
    end
  end

  // BOUNDS
  // A low sum is never above 0 and a high sum never below, so each bound is clamped on one side only.
  logic signed [SUM_W-1:0] sum_low[ROWS];
  logic signed [SUM_W-1:0] sum_high[ROWS];
  logic signed [Z_W-1:0] zmin_q[MAX_LEVELS];
  logic signed [Z_W-1:0] zmax_q[MAX_LEVELS];

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      sum_low[row] = (SUM_W'(quad_low[row][0]) + SUM_W'(quad_low[row][1])) +
          (SUM_W'(quad_low[row][2]) + SUM_W'(quad_low[row][3]));
      sum_high[row] = (SUM_W'(quad_high[row][0]) + SUM_W'(quad_high[row][1])) +
          (SUM_W'(quad_high[row][2]) + SUM_W'(quad_high[row][3]));
    end
  end

  always_ff @(posedge clk) begin
    if (quad_valid) begin
      for (int row = 0; row < ROWS; row++) begin
        int level;
        level = ROWS * int'(quad_block) + row;
        if (level < 2 * int'(quad_layers)) begin
          zmin_q[level] <= sum_low[row] < SUM_FLOOR ? Z_W'(SUM_FLOOR) : Z_W'(sum_low[row]);
          zmax_q[level] <= sum_high[row] > SUM_CEILING ? Z_W'(SUM_CEILING) : Z_W'(sum_high[row]);
        end else begin
          zmin_q[level] <= quad_wmin;
          zmax_q[level] <= quad_wmax;
        end
      end
    end
  end

  always_comb begin
    bounds_data = '0;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      bounds_data[Z_W*level+:Z_W] = zmin_q[level];
      bounds_data[MAX_LEVELS*Z_W+Z_W*level+:Z_W] = zmax_q[level];
    end
  end

endmodule
