// Interface, output-shape, timing and schedule checks of the QR unit, bound into every instance.
module tgl_qrd_check
  import tgl_pkg::*;
  import tgl_qrd_sched_pkg::*;
  import tgl_qrd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic        [      14:0] stage_rst_n,    // reset stages of the array, boundary and units
    input logic                     mat_valid,
    input logic                     mat_ready,
    input logic                     mat_last,
    input logic        [       3:0] mat_row_index,
    input logic                     prep_valid,
    input logic                     prep_ready,
    input logic                     prep_last,
    input prep_kind_e               prep_kind,
    input logic        [       3:0] prep_index,
    input mat_hdr_t                 prep_hdr,
    input lll_status_t              prep_status,
    input logic        [PREP_W-1:0] prep_data,
    input logic        [       3:0] row_count,
    input logic                     out_busy,
    input logic                     drain_start
);

  // first row to the last context beat, with the last row updating and with it held
  localparam int LATENCY = 416;
  localparam int LATENCY_HELD = 407;
  localparam int NUM_BEATS = PREP_BEATS_QR;
  localparam int RCOL_FIRST = 2;
  localparam int QROW_FIRST = RCOL_FIRST + MAX_LEVELS;
  localparam int LAST_ROW = MAX_PORTS - 1;
  localparam int LAST_DISP_OFFSET = 4;  // the last displacement must reach the buffer before DIAG
  localparam int ROW_DELAY = 1;  // registers from the row select of a cell unit to its first engine
  localparam int DISP_LOAD = 2;  // the displacement word is loaded two cycles after the row

  // SCHEDULE TABLE
  // The slot table is generated, so its timing rules are checked once at time zero.
  initial begin
    int found;
    int start;
    int above;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      for (int col = stage + 1; col < NUM_COLS; col++) begin
        found = 0;
        start = -1;
        for (int unit = 0; unit < NUM_UNITS; unit++) begin
          for (int residue = 0; residue < PERIOD; residue++) begin
            if (SLOT[unit][residue].valid && int'(SLOT[unit][residue].stage) == stage &&
                int'(SLOT[unit][residue].col) == col) begin
              found++;
              start = UNIT_TAP[unit][residue];
              assert (CELL_UNIT[stage][col] == unit)
              else $error("cell %0d.%0d: owner table disagrees", stage, col);
              assert (start % PERIOD == residue && start > STAGE_START[stage] &&
                      start <= STAGE_START[stage] + PERIOD)
              else $error("cell %0d.%0d: start %0d outside its row window", stage, col, start);
              if (stage > 0) begin
                assert (UNIT_SOURCE[unit][residue] == CELL_UNIT[stage-1][col])
                else $error("cell %0d.%0d: source table disagrees", stage, col);
              end
            end
          end
        end
        assert (found == 1)
        else $error("cell %0d.%0d placed %0d times", stage, col, found);
        if (stage == 0) begin
          assert (start - ROW_DELAY >= ((col == DISP_COL) ? DISP_LOAD : 0) &&
                  start - ROW_DELAY <= PERIOD - 1 + ((col == DISP_COL) ? DISP_LOAD : 0))
          else $error("cell 0.%0d selects its row word outside the cycles that hold it", col);
        end else begin
          above = -1;
          for (int unit = 0; unit < NUM_UNITS; unit++) begin
            for (int residue = 0; residue < PERIOD; residue++) begin
              if (SLOT[unit][residue].valid && int'(SLOT[unit][residue].stage) == stage - 1 &&
                  int'(SLOT[unit][residue].col) == col)
                above = UNIT_TAP[unit][residue];
            end
          end
          assert (start == above + CELL_LATENCY + X_DELAY)
          else $error("cell %0d.%0d does not start when its x arrives", stage, col);
        end
        if (col == stage + 1 && stage + 1 < NUM_STAGES) begin
          assert (STAGE_START[stage+1] == start + CELL_LATENCY + BOUNDARY_X_DELAY)
          else $error("row %0d does not start when its x arrives", stage + 1);
        end
        if (stage == NUM_STAGES - 1 && col == DISP_COL) begin
          assert (start <= STAGE_START[stage] + 1 + LAST_DISP_OFFSET)
          else $error("last displacement cell starts too late for the DIAG beat");
        end
      end
      assert (BOUNDARY_STAGE[STAGE_START[stage]%PERIOD] == stage)
      else $error("row %0d shares its boundary slot", stage);
    end
  end

  // RESET
  // No row is taken while a reset stage is low.
  assert property (@(posedge clk) mat_ready |-> (&stage_rst_n))
  else $error("row ready while the array is in reset");

  // MATRIX INPUT
  assert property (@(posedge clk) disable iff (!rst_n) mat_valid && mat_ready |-> mat_row_index == row_count)
  else $error("row %0d arrived where row %0d was due", mat_row_index, row_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      mat_valid && mat_ready |-> mat_last == (int'(mat_row_index) == LAST_ROW))
  else $error("last flag on row %0d", mat_row_index);

  assert property (@(posedge clk) disable iff (!rst_n)
      mat_valid && mat_ready && int'(row_count) == LAST_ROW |-> !out_busy)
  else $error("last row taken while the output buffer is full");

  // The sink may hold a waiting row for at most one row period once the array is out of reset and
  // the output buffer is free. The count restarts while the buffer holds the last row, because that
  // row then waits for its phase.
  int wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !(&stage_rst_n) || !mat_valid || mat_ready ||
        (int'(row_count) == LAST_ROW && out_busy)) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < PERIOD)
  else $error("row waited %0d cycles", wait_cycles);

  // CONTEXT OUTPUT
  assert property (@(posedge clk) disable iff (!rst_n) prep_valid && !prep_ready |=> prep_valid &&
      $stable(
      prep_kind
  ) && $stable(
      prep_index
  ) && $stable(
      prep_last
  ) && $stable(
      prep_data
  ) && $stable(
      prep_hdr
  ))
  else $error("context beat changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) drain_start |-> !prep_valid)
  else $error("drain started over an open context");

  int beat;

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= 0;
    else if (prep_valid && prep_ready) beat <= prep_last ? 0 : beat + 1;
  end

  function automatic prep_kind_e kind_of(input int beat_number);
    if (beat_number < RCOL_FIRST) return PREP_DIAG;
    if (beat_number < QROW_FIRST) return PREP_RCOL;
    return PREP_QROW;
  endfunction

  function automatic int index_of(input int beat_number);
    if (beat_number < RCOL_FIRST) return beat_number;
    if (beat_number < QROW_FIRST) return beat_number - RCOL_FIRST;
    return beat_number - QROW_FIRST;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) prep_valid |-> prep_kind == kind_of(
      beat
  ) && int'(prep_index) == index_of(
      beat
  ) && prep_last == (beat == NUM_BEATS - 1) && prep_status == '0)
  else $error("context beat %0d out of order (kind %0d index %0d)", beat, prep_kind, prep_index);

  // REAL FORM
  // Column l holds nothing below the diagonal, a non-negative diagonal, and a zero above it where
  // the diagonal is the lower entry of its 2 x 2 block.
  function automatic logic rcol_ok(input logic [PREP_W-1:0] data, input int col);
    for (int row = 0; row < PREP_W / DATA_W; row++) begin
      if (row == col) begin
        if (data[DATA_W*row+DATA_W-1]) return 1'b0;
      end else if (row > col || (col % 2 == 1 && row == col - 1)) begin
        if (data[DATA_W*row+:DATA_W] != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Both real levels of a layer carry the reciprocal of the same diagonal.
  function automatic logic recip_ok(input logic [PREP_W-1:0] data);
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (data[RECIP_W*2*layer+:RECIP_W] != data[RECIP_W*(2*layer+1)+:RECIP_W]) return 1'b0;
    end
    return data[PREP_W-1:MAX_LEVELS*RECIP_W] == '0;
  endfunction

  // Odd rows of Q repeat the even rows with the parts exchanged.
  function automatic logic qrow_pair_ok(input logic [PREP_W-1:0] even,
                                        input logic [PREP_W-1:0] odd);
    logic [DATA_W-1:0] re;
    logic [DATA_W-1:0] neg_im;
    logic [DATA_W-1:0] im;
    for (int port = 0; port < MAX_PORTS; port++) begin
      re = even[2*DATA_W*port+:DATA_W];
      neg_im = even[2*DATA_W*port+DATA_W+:DATA_W];
      im = odd[2*DATA_W*port+:DATA_W];
      if (odd[2*DATA_W*port+DATA_W+:DATA_W] != re) return 1'b0;
      if (neg_im != ((im == {1'b1, {(DATA_W - 1) {1'b0}}}) ? {1'b0, {(DATA_W - 1) {1'b1}}} : -im))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && prep_kind == PREP_RCOL |-> rcol_ok(
      prep_data, int'(prep_index)
  ))
  else $error("R column %0d is not upper triangular with a non-negative real diagonal", prep_index);

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && prep_kind == PREP_DIAG && prep_index == 4'd0 |-> recip_ok(
      prep_data
  ))
  else $error("DIAG 0 reciprocals not paired or bits set above them");

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && prep_kind == PREP_DIAG && prep_index == 4'd1 |->
      prep_data[PREP_W-1:MAX_LEVELS*DATA_W] == '0)
  else $error("DIAG 1 has bits set above the displacement");

  logic [PREP_W-1:0] qrow_even;

  always_ff @(posedge clk) begin
    if (prep_valid && prep_ready && prep_kind == PREP_QROW && !prep_index[0])
      qrow_even <= prep_data;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && prep_kind == PREP_QROW && prep_index[0] |-> qrow_pair_ok(
      qrow_even, prep_data
  ))
  else $error("Q row %0d does not pair with row %0d", prep_index, prep_index - 4'd1);

  // LATENCY
  // A matrix whose rows were taken in consecutive windows and whose context left without a stall
  // finishes exactly LATENCY cycles after its first row, or LATENCY_HELD when its last row is held.
  longint cycle;
  longint entering_start;
  longint entering_last;
  logic   entering_clean;
  longint waiting_start;
  logic   waiting_clean;
  logic   waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= 0;
      waiting <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (mat_valid && mat_ready) begin
        entering_last <= cycle;
        if (row_count == '0) begin
          entering_start <= cycle;
          entering_clean <= 1'b1;
        end else if (cycle - entering_last != longint'(PERIOD)) begin
          entering_clean <= 1'b0;
        end
        if (int'(row_count) == LAST_ROW) begin
          waiting <= 1'b1;
          waiting_start <= entering_start;
          waiting_clean <= entering_clean && cycle - entering_last == longint'(PERIOD);
        end
      end
      if (prep_valid && !prep_ready) waiting_clean <= 1'b0;
      if (prep_valid && prep_ready && prep_last) waiting <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && prep_ready && prep_last && waiting_clean |->
      cycle - waiting_start == longint'((int'(prep_hdr.ports) == MAX_PORTS) ? LATENCY : LATENCY_HELD))
  else
    $error(
        "context left %0d cycles after its first row", $sampled(cycle) - $sampled(waiting_start)
    );

  assert property (@(posedge clk) disable iff (!rst_n) prep_valid |-> waiting)
  else $error("context beat without a matrix");

  // COVERAGE
  cover property (@(posedge clk) prep_valid && !prep_ready);
  cover property (@(posedge clk) mat_valid && !mat_ready && int'(row_count) == LAST_ROW && out_busy);
  cover property (@(posedge clk) prep_valid && prep_ready && prep_last && waiting_clean);

endmodule

bind tgl_qrd tgl_qrd_check u_qrd_check (
    .clk(clk),
    .rst_n(rst_n),
    .stage_rst_n({
      row_rst_n,
      out_rst_n,
      u_boundary.stage_rst_n,
      g_unit[0].u_unit.stage_rst_n,
      g_unit[1].u_unit.stage_rst_n,
      g_unit[2].u_unit.stage_rst_n,
      g_unit[3].u_unit.stage_rst_n,
      g_unit[4].u_unit.stage_rst_n,
      g_unit[5].u_unit.stage_rst_n,
      g_unit[6].u_unit.stage_rst_n,
      g_unit[7].u_unit.stage_rst_n,
      g_unit[8].u_unit.stage_rst_n,
      g_unit[9].u_unit.stage_rst_n,
      g_unit[10].u_unit.stage_rst_n,
      g_unit[11].u_unit.stage_rst_n
    }),
    .mat_valid(mat.valid),
    .mat_ready(mat.ready),
    .mat_last(mat.last),
    .mat_row_index(mat.row_index),
    .prep_valid(prep.valid),
    .prep_ready(prep.ready),
    .prep_last(prep.last),
    .prep_kind(prep.kind),
    .prep_index(prep.index),
    .prep_hdr(prep.hdr),
    .prep_status(prep.status),
    .prep_data(prep.data),
    .row_count(row_count),
    .out_busy(out_busy),
    .drain_start(drain_start)
);
