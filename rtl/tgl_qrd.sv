// Sorted MMSE-extended QR decomposition on a folded systolic CORDIC array.
module tgl_qrd
  import tgl_pkg::*;
  import tgl_qrd_sched_pkg::*;
  import tgl_qrd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          tgl_mat_if.sink    mat,
          tgl_prep_if.source prep
);

  localparam int NUM_BEATS = PREP_BEATS_QR;
  localparam int BEAT_W = $clog2(NUM_BEATS);
  localparam int ROW_W = 4;
  localparam int LAST_ROW = MAX_PORTS - 1;
  localparam int H_SHIFT = CORDIC_FRAC - H_FRAC;
  localparam int DISP_PART_W = DATA_W + 3;  // sum of two column terms
  localparam int Q_START = MAX_LAYERS;

  // RESET STAGE
  // rst_n reaches the array logic through registers of its own, as it reaches the units and the
  // boundary, so every part leaves reset in the same cycle. The row side and the output side each
  // have one.
  logic row_rst_n;
  logic out_rst_n;

  always_ff @(posedge clk) begin
    row_rst_n <= rst_n;
    out_rst_n <= rst_n;
  end

  // PHASE
  // Rows enter every PERIOD cycles at phase 0. The read and write phases name the residue of the
  // cells that reach their state read and state write in this cycle.
  logic [PHASE_W-1:0] phase;
  logic [PHASE_W-1:0] phase_read;
  logic [PHASE_W-1:0] phase_write;

  always_ff @(posedge clk) begin
    if (!row_rst_n) begin
      phase <= '0;
      phase_read <= PHASE_W'(PERIOD - READ_STAGE);
      phase_write <= PHASE_W'(2 * PERIOD - CELL_LATENCY);
    end else begin
      phase <= phase_after(phase, 1);
      phase_read <= phase_after(phase_read, 1);
      phase_write <= phase_after(phase_write, 1);
    end
  end

  // ROW ACCEPT
  // A row is taken only in the cycle before phase 0, and the last row of a matrix waits until the
  // previous context has left the output buffer. mat.ready follows the reset stage and not rst_n
  // itself, so no path runs from the reset port to the ready port. A row taken in the first cycle of
  // a reset, while the stage is still high, is cleared by the stage in the next cycle, and the
  // sender is reset at the same edge.
  logic [ROW_W-1:0] row_count;
  logic out_busy;
  logic row_open;
  logic take;
  logic drain_done;

  assign row_open = row_rst_n && int'(phase) == ACCEPT_PHASE &&
      (int'(row_count) != LAST_ROW || !out_busy);
  assign mat.ready = row_open;
  assign take = mat.valid && row_open;

  always_ff @(posedge clk) begin
    if (!row_rst_n) begin
      row_count <= '0;
      out_busy  <= 1'b0;
    end else begin
      if (take) row_count <= row_count + 1'b1;
      if (take && int'(row_count) == LAST_ROW) out_busy <= 1'b1;
      else if (drain_done) out_busy <= 1'b0;
    end
  end

  // Rows are counted here. Their index and last flag are checked against the count, not used.
  logic unused_row_tag;

  assign unused_row_tag = mat.last ^ (^mat.row_index);

  // ARRAY INPUT
  // A taken row goes straight into the row registers. Columns at or above the layer count are
  // forced to zero, and the displacement term is summed over the used layers in the two cycles
  // after, so column 24 is loaded two cycles after the rest.
  cword_t row_x[NUM_COLS];
  logic signed [DISP_PART_W-1:0] disp_re_part[MAX_LAYERS/2];
  logic signed [DISP_PART_W-1:0] disp_im_part[MAX_LAYERS/2];
  token_t take_token;

  always_comb begin
    take_token.valid  = take;
    take_token.first  = row_count == '0;
    take_token.last   = int'(row_count) == LAST_ROW;
    take_token.update = int'(row_count) < int'(mat.hdr.ports);
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int col = 0; col < MAX_LAYERS; col++) begin
        if (col < int'(mat.hdr.layers)) begin
          row_x[col].re <= W'($signed(mat.row[col][DATA_W-1:0])) <<< H_SHIFT;
          row_x[col].im <= W'($signed(mat.row[col][2*DATA_W-1:DATA_W])) <<< H_SHIFT;
        end else begin
          row_x[col] <= '0;
        end
      end
      for (int port = 0; port < MAX_PORTS; port++) begin
        row_x[Q_START+port].re <= (port == int'(row_count)) ? W'(1 << CORDIC_FRAC) : '0;
        row_x[Q_START+port].im <= '0;
      end
    end
    if (int'(phase) == 0) begin
      for (int pair = 0; pair < MAX_LAYERS / 2; pair++) begin
        disp_re_part[pair] <= disp_term(row_x[2*pair], 1'b1) + disp_term(row_x[2*pair+1], 1'b1);
        disp_im_part[pair] <= disp_term(row_x[2*pair], 1'b0) + disp_term(row_x[2*pair+1], 1'b0);
      end
    end
    if (int'(phase) == 1) begin
      row_x[DISP_COL].re <= disp_sum(disp_re_part) <<< H_SHIFT;
      row_x[DISP_COL].im <= disp_sum(disp_im_part) <<< H_SHIFT;
    end
  end

  // Re h - Im h for the real part of the displacement input, Re h + Im h for the imaginary part,
  // from a row register, where unused layers are already zero
  function automatic logic signed [DISP_PART_W-1:0] disp_term(input cword_t value,
                                                              input logic real_part);
    logic signed [DISP_PART_W-1:0] h_re;
    logic signed [DISP_PART_W-1:0] h_im;
    h_re = DISP_PART_W'($signed(value.re[H_SHIFT+:DATA_W]));
    h_im = DISP_PART_W'($signed(value.im[H_SHIFT+:DATA_W]));
    return real_part ? h_re - h_im : h_re + h_im;
  endfunction

  function automatic word_t disp_sum(input logic signed [DISP_PART_W-1:0] part[MAX_LAYERS/2]);
    return (W'(part[0]) + W'(part[1])) + (W'(part[2]) + W'(part[3]));
  endfunction

  // TOKENS
  // Position n holds the row taken n + 1 cycles ago.
  token_t [TOKEN_DEPTH-1:0] token_pipe;

  always_ff @(posedge clk) begin
    if (!row_rst_n) token_pipe <= '0;
    else token_pipe <= {token_pipe[TOKEN_DEPTH-2:0], take_token};
  end

  // MATRIX PARAMETERS PER STAGE
  // Each stage takes sigma and the layer count when the first row of a matrix reaches it, and keeps
  // them for the sixteen rows that follow.
  params_t params[NUM_STAGES];

  always_ff @(posedge clk) begin
    if (take && row_count == '0) begin
      params[0].sigma  <= mat.hdr.sigma;
      params[0].layers <= mat.hdr.layers;
    end
    for (int stage = 1; stage < NUM_STAGES; stage++) begin
      if (token_pipe[STAGE_START[stage]].valid && token_pipe[STAGE_START[stage]].first)
        params[stage] <= params[stage-1];
    end
  end

  // ARRAY
  logic [NUM_STAGES-1:0] negate;
  logic [CORDIC_ITER-1:0] dir_first[NUM_STAGES];
  logic [CORDIC_ITER-1:0] dir_second[NUM_STAGES];
  logic live_negate;
  logic [CORDIC_ITER-1:0] live_first;
  logic [CORDIC_ITER-1:0] live_second;
  cword_t unit_x[NUM_UNITS];
  logic [NUM_UNITS-1:0] unit_out_valid;
  logic [STAGE_W-1:0] unit_out_stage[NUM_UNITS];
  logic [COL_W-1:0] unit_out_col[NUM_UNITS];
  cword_t unit_out_value[NUM_UNITS];
  logic diag_out_valid;
  logic [STAGE_W-1:0] diag_out_stage;
  word_t diag_out_value;

  // BOUNDARY
  // The boundary reads sigma of its stages, never the layer count.
  token_t [TOKEN_DEPTH-1:0] boundary_token_pipe;
  cword_t boundary_unit_x[NUM_UNITS];
  params_t boundary_params[NUM_STAGES];

  always_comb begin
    for (int position = 0; position < TOKEN_DEPTH; position++) begin
      boundary_token_pipe[position] = BOUNDARY_TOKENS[position] ? token_pipe[position] : '0;
    end
    for (int source = 0; source < NUM_UNITS; source++) begin
      boundary_unit_x[source] = BOUNDARY_SOURCES[source] ? unit_x[source] : '0;
    end
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      boundary_params[stage] = '0;
      if (BOUNDARY_STAGES[stage]) boundary_params[stage].sigma = params[stage].sigma;
    end
  end

  tgl_qrd_boundary u_boundary (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (phase),
      .token_pipe (boundary_token_pipe),
      .row_x      (row_x[0]),
      .unit_x     (boundary_unit_x),
      .params     (boundary_params),
      .negate     (negate),
      .dir_first  (dir_first),
      .dir_second (dir_second),
      .live_negate(live_negate),
      .live_first (live_first),
      .live_second(live_second),
      .out_valid  (diag_out_valid),
      .out_stage  (diag_out_stage),
      .out_value  (diag_out_value)
  );

  // CELL UNITS
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
    token_t [TOKEN_DEPTH-1:0] used_token_pipe;
    cword_t used_row_x[NUM_COLS];
    cword_t used_unit_x[NUM_UNITS];
    logic [NUM_STAGES-1:0] used_negate;
    logic [CORDIC_ITER-1:0] used_first[NUM_STAGES];
    logic [CORDIC_ITER-1:0] used_second[NUM_STAGES];
    params_t used_params[NUM_STAGES];

    always_comb begin
      for (int position = 0; position < TOKEN_DEPTH; position++) begin
        used_token_pipe[position] = UNIT_TOKENS[unit][position] ? token_pipe[position] : '0;
      end
      for (int col = 0; col < NUM_COLS; col++) begin
        used_row_x[col] = UNIT_ROW_COLS[unit][col] ? row_x[col] : '0;
      end
      for (int source = 0; source < NUM_UNITS; source++) begin
        used_unit_x[source] = UNIT_SOURCES[unit][source] ? unit_x[source] : '0;
      end
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        used_negate[stage] = UNIT_NEGATE_STAGES[unit][stage] && negate[stage];
        used_first[stage]  = UNIT_FIRST_BITS[unit][CORDIC_ITER*stage+:CORDIC_ITER] & dir_first[stage];
        used_second[stage] = UNIT_SECOND_BITS[unit][CORDIC_ITER*stage+:CORDIC_ITER] & dir_second[stage];
        used_params[stage] = UNIT_PARAM_STAGES[unit][stage] ? params[stage] : '0;
      end
    end

    tgl_qrd_unit #(
        .UNIT(unit)
    ) u_unit (
        .clk        (clk),
        .rst_n      (rst_n),
        .phase      (phase),
        .phase_read (phase_read),
        .phase_write(phase_write),
        .token_pipe (used_token_pipe),
        .row_x      (used_row_x),
        .unit_x     (used_unit_x),
        .negate     (used_negate),
        .dir_first  (used_first),
        .dir_second (used_second),
        .live_negate(UNIT_LAG1[unit] && live_negate),
        .live_first (UNIT_LAG1[unit] ? live_first : '0),
        .live_second(UNIT_LAG1[unit] ? live_second : '0),
        .params     (used_params),
        .x_out      (unit_x[unit]),
        .out_valid  (unit_out_valid[unit]),
        .out_stage  (unit_out_stage[unit]),
        .out_col    (unit_out_col[unit]),
        .out_value  (unit_out_value[unit])
    );
  end

  // OUTPUT FORMATS
  function automatic logic [DATA_W-1:0] round_sat(input word_t value, input int shift);
    logic signed [W:0] rounded;
    rounded = (shift == 0) ? (W + 1)'(value) : ((W + 1)'(value) + ((W + 1)'(1) <<< (shift - 1))) >>> shift;
    if (rounded > (W + 1)'((1 << (DATA_W - 1)) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
    if (rounded < -(W + 1)'(1 << (DATA_W - 1))) return {1'b1, {(DATA_W - 1) {1'b0}}};
    return rounded[DATA_W-1:0];
  endfunction

  // R, Q1^H and displacement words of one complex state value
  function automatic logic [2*DATA_W-1:0] out_word(input cword_t value,
                                                   input logic [COL_W-1:0] col);
    if (int'(col) < Q_START) begin
      return {round_sat(value.im, CORDIC_FRAC - R_FRAC), round_sat(value.re, CORDIC_FRAC - R_FRAC)};
    end
    if (int'(col) == DISP_COL) begin
      return {
        round_sat(value.im, CORDIC_FRAC - DISP_FRAC), round_sat(value.re, CORDIC_FRAC - DISP_FRAC)
      };
    end
    return {round_sat(value.im, 0), round_sat(value.re, 0)};
  endfunction

  logic [NUM_UNITS-1:0] conv_valid;
  logic [STAGE_W-1:0] conv_stage[NUM_UNITS];
  logic [COL_W-1:0] conv_col[NUM_UNITS];
  logic [2*DATA_W-1:0] conv_value[NUM_UNITS];
  logic [DATA_W-1:0] diag_conv_value;

  always_ff @(posedge clk) begin
    if (!out_rst_n) conv_valid <= '0;
    else conv_valid <= unit_out_valid;
  end

  always_ff @(posedge clk) begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      conv_stage[unit] <= unit_out_stage[unit];
      conv_col[unit]   <= unit_out_col[unit];
      conv_value[unit] <= out_word(unit_out_value[unit], unit_out_col[unit]);
    end
  end

  // The last diagonal leads to the first context beat through its reciprocal, so the diagonal is
  // rounded on its way into the reciprocal unit and not registered first. The reciprocal unit
  // registers after its normalization, which leaves the rounding most of a cycle.
  assign diag_conv_value = round_sat(diag_out_value, CORDIC_FRAC - R_FRAC);

  // OUTPUT BUFFER
  // Every entry has one owning unit, so its write needs no arbitration.
  logic [2*DATA_W-1:0] out_r[MAX_LAYERS][MAX_LAYERS];
  logic [2*DATA_W-1:0] out_q[MAX_LAYERS][MAX_PORTS];
  logic [2*DATA_W-1:0] out_disp[MAX_LAYERS];
  logic [DATA_W-1:0] out_diag[MAX_LAYERS];
  logic [RECIP_W-1:0] out_recip[MAX_LAYERS];

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_out_stage
    for (genvar col = stage + 1; col < NUM_COLS; col++) begin : g_out_col
      logic write;

      assign write = conv_valid[CELL_UNIT[stage][col]] &&
          int'(conv_stage[CELL_UNIT[stage][col]]) == stage &&
          int'(conv_col[CELL_UNIT[stage][col]]) == col;

      if (col < Q_START) begin : g_r
        always_ff @(posedge clk) begin
          if (write) out_r[stage][col] <= conv_value[CELL_UNIT[stage][col]];
        end
      end else if (col == DISP_COL) begin : g_disp
        always_ff @(posedge clk) begin
          if (write) out_disp[stage] <= conv_value[CELL_UNIT[stage][col]];
        end
      end else begin : g_q
        always_ff @(posedge clk) begin
          if (write) out_q[stage][col-Q_START] <= conv_value[CELL_UNIT[stage][col]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (diag_out_valid) out_diag[diag_out_stage] <= diag_conv_value;
  end

  // RECIPROCALS
  logic recip_valid;
  logic [RECIP_W-1:0] recip_value;
  logic [STAGE_W-1:0] recip_count;

  tgl_nr_recip #(
      .IN_W(DATA_W),
      .FI  (R_FRAC),
      .FO  (RECIP_FRAC),
      .WO  (RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (out_rst_n),
      .in_valid (diag_out_valid),
      .in_value (diag_conv_value),
      .out_valid(recip_valid),
      .out_value(recip_value)
  );

  // Diagonals leave stage by stage, so the reciprocals arrive in row order.
  always_ff @(posedge clk) begin
    if (!out_rst_n) recip_count <= '0;
    else if (recip_valid) recip_count <= recip_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (recip_valid) out_recip[recip_count] <= recip_value;
  end

  // OUTPUT HEADER
  mat_hdr_t out_hdr;

  always_ff @(posedge clk) begin
    if (take && int'(row_count) == LAST_ROW) out_hdr <= mat.hdr;
  end

  // DRAIN
  // The beat register is loaded with DIAG 0 in the cycle the last reciprocal arrives, so that
  // reciprocal is taken from the reciprocal unit rather than from the buffer.
  logic [BEAT_W-1:0] beat;  // next beat to load
  logic draining;
  logic prep_valid;
  logic prep_last;
  logic drain_start;
  logic load;

  assign drain_start = recip_valid && int'(recip_count) == MAX_LAYERS - 1;
  assign load = (drain_start || draining) && (!prep_valid || prep.ready);
  assign drain_done = prep_valid && prep.ready && prep_last;

  always_ff @(posedge clk) begin
    if (!out_rst_n) begin
      draining <= 1'b0;
      prep_valid <= 1'b0;
      beat <= '0;
    end else begin
      if (drain_start) draining <= 1'b1;
      else if (load && int'(beat) == NUM_BEATS - 1) draining <= 1'b0;
      if (load) begin
        prep_valid <= 1'b1;
        beat <= (int'(beat) == NUM_BEATS - 1) ? '0 : beat + 1'b1;
      end else if (prep.ready) begin
        prep_valid <= 1'b0;
      end
    end
  end

  // BEAT CONTENTS
  localparam int RCOL_FIRST = 2;
  localparam int QROW_FIRST = RCOL_FIRST + MAX_LEVELS;

  function automatic logic [DATA_W-1:0] neg_sat(input logic [DATA_W-1:0] value);
    if (value == {1'b1, {(DATA_W - 1) {1'b0}}}) return {1'b0, {(DATA_W - 1) {1'b1}}};
    return -value;
  endfunction

  // Real entry (row, col) of the 2 x 2 block of complex word {im, re}
  function automatic logic [DATA_W-1:0] real_entry(input logic [2*DATA_W-1:0] word,
                                                   input logic row_odd, input logic col_odd);
    case ({
      row_odd, col_odd
    })
      2'b00:   return word[DATA_W-1:0];
      2'b01:   return neg_sat(word[2*DATA_W-1:DATA_W]);
      2'b10:   return word[2*DATA_W-1:DATA_W];
      default: return word[DATA_W-1:0];
    endcase
  endfunction

  logic [PREP_W-1:0] beat_data;
  prep_kind_e beat_kind;
  logic [3:0] beat_index;
  logic [RECIP_W-1:0] last_recip;
  logic [2:0] complex_index;
  logic [2*DATA_W-1:0] r_column[MAX_LAYERS];
  logic [2*DATA_W-1:0] q_row[MAX_PORTS];

  assign last_recip = drain_start ? recip_value : out_recip[MAX_LAYERS-1];
  assign complex_index = beat_index[3:1];

  // Complex column of R and complex row of Q1^H behind the beat
  always_comb begin
    for (int row = 0; row < MAX_LAYERS; row++) begin
      r_column[row] = '0;
      for (int col = row + 1; col < MAX_LAYERS; col++) begin
        if (int'(complex_index) == col) r_column[row] = out_r[row][col];
      end
      if (int'(complex_index) == row) r_column[row] = {{DATA_W{1'b0}}, out_diag[row]};
    end
    for (int port = 0; port < MAX_PORTS; port++) q_row[port] = out_q[complex_index][port];
  end

  always_comb begin
    beat_data  = '0;
    beat_kind  = PREP_DIAG;
    beat_index = '0;
    if (int'(beat) < RCOL_FIRST) begin
      beat_index = 4'(beat);
    end else if (int'(beat) < QROW_FIRST) begin
      beat_kind  = PREP_RCOL;
      beat_index = 4'(int'(beat) - RCOL_FIRST);
    end else begin
      beat_kind  = PREP_QROW;
      beat_index = 4'(int'(beat) - QROW_FIRST);
    end

    case (beat_kind)
      PREP_DIAG: begin
        if (beat_index[0]) begin
          for (int layer = 0; layer < MAX_LAYERS; layer++) begin
            beat_data[2*DATA_W*layer+:2*DATA_W] = out_disp[layer];
          end
        end else begin
          for (int level = 0; level < MAX_LEVELS - 2; level++) begin
            beat_data[RECIP_W*level+:RECIP_W] = out_recip[level/2];
          end
          beat_data[RECIP_W*(MAX_LEVELS-2)+:2*RECIP_W] = {last_recip, last_recip};
        end
      end
      PREP_RCOL: begin
        for (int level = 0; level < MAX_LEVELS; level++) begin
          if (level <= int'(beat_index)) begin
            beat_data[DATA_W*level+:DATA_W] =
                real_entry(r_column[level/2], 1'(level % 2), beat_index[0]);
          end
        end
      end
      default: begin
        for (int port = 0; port < MAX_PORTS; port++) begin
          beat_data[2*DATA_W*port+:DATA_W] = real_entry(q_row[port], beat_index[0], 1'b0);
          beat_data[2*DATA_W*port+DATA_W+:DATA_W] = real_entry(q_row[port], beat_index[0], 1'b1);
        end
      end
    endcase
  end

  // BEAT REGISTER
  prep_kind_e prep_kind;
  logic [3:0] prep_index;
  logic [PREP_W-1:0] prep_data;

  always_ff @(posedge clk) begin
    if (load) begin
      prep_kind  <= beat_kind;
      prep_index <= beat_index;
      prep_last  <= int'(beat) == NUM_BEATS - 1;
      prep_data  <= beat_data;
    end
  end

  // The beat register is cleared one cycle after rst_n falls, so its valid is masked in that cycle.
  assign prep.valid = prep_valid && out_rst_n;
  assign prep.last = prep_last;
  assign prep.kind = prep_kind;
  assign prep.index = prep_index;
  assign prep.hdr = out_hdr;
  assign prep.status = '0;
  assign prep.data = prep_data;

endmodule
