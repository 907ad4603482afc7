// Context stream, order, range, condition and latency checks of the lattice reduction unit.
module tgl_lll_result_check
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  dp_reset,
    input logic                                  in_valid,
    input logic                                  in_ready,
    input logic                                  in_last,
    input prep_kind_e                            in_kind,
    input logic        [  DIM_W-1:0]             in_index,
    input mat_hdr_t                              in_hdr,
    input logic        [ PREP_W-1:0]             in_data,
    input logic                                  out_valid,
    input logic                                  out_ready,
    input logic                                  out_last,
    input prep_kind_e                            out_kind,
    input logic        [  DIM_W-1:0]             out_index,
    input mat_hdr_t                              out_hdr,
    input lll_status_t                           out_status,
    input logic        [ PREP_W-1:0]             out_data,
    input logic        [ENGINES-1:0]             engine_valid,   // engine output registers
    input logic        [ENGINES-1:0]             engine_ready,
    input logic        [ENGINES-1:0]             engine_last,
    input prep_kind_e  [ENGINES-1:0]             engine_kind,
    input logic        [ENGINES-1:0][ DIM_W-1:0] engine_index,
    input mat_hdr_t    [ENGINES-1:0]             engine_hdr,
    input lll_status_t [ENGINES-1:0]             engine_status,
    input logic        [ENGINES-1:0][PREP_W-1:0] engine_data,
    input logic                                  out_turn,
    input logic        [ENGINES-1:0]             beat_dropped,   // flags per output register
    input logic        [ENGINES-1:0]             beat_limit
);

  localparam int LEVELS = MAX_LEVELS;
  localparam int IN_FLIGHT = 4;  // two engines, one of them refilling, and the output register
  localparam int ORDER_W = $clog2(IN_FLIGHT);
  localparam int T_ENTRIES = PREP_W / T_W;
  localparam int T_BEAT_ROWS = PREP_W / (LEVELS * T_W);
  localparam int SINGULAR_NORM2 = 16;  // a row of R^-1 with a squared norm above 1/16

  logic reset;
  assign reset = !rst_n || dp_reset;

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (reset) in_valid && !in_ready |=> in_valid && $stable(
      {in_kind, in_index, in_last, in_hdr, in_data}
  ))
  else $error("reduction input beat changed while stalled");

  assert property (@(posedge clk) disable iff (reset) out_valid && !out_ready |=> out_valid && $stable(
      {out_kind, out_index, out_last, out_hdr, out_status, out_data}
  ))
  else $error("reduction output beat changed while stalled");

  // BEAT ORDER
  int in_beat;
  int out_beat;
  mat_hdr_t in_hdr_held;
  mat_hdr_t out_hdr_held;
  lll_status_t out_status_held;

  always_ff @(posedge clk) begin
    if (reset) begin
      in_beat  <= 0;
      out_beat <= 0;
    end else begin
      if (in_valid && in_ready) begin
        in_beat <= in_last ? 0 : in_beat + 1;
        if (in_beat == 0) in_hdr_held <= in_hdr;
      end
      if (out_valid && out_ready) begin
        out_beat <= out_last ? 0 : out_beat + 1;
        if (out_beat == 0) begin
          out_hdr_held <= out_hdr;
          out_status_held <= out_status;
        end
      end
    end
  end

  function automatic prep_kind_e in_kind_of(input int beat);
    if (beat < 2) return PREP_DIAG;
    if (beat < 2 + LEVELS) return PREP_RCOL;
    return PREP_QROW;
  endfunction

  function automatic int in_index_of(input int beat);
    if (beat < 2) return beat;
    if (beat < 2 + LEVELS) return beat - 2;
    return beat - 2 - LEVELS;
  endfunction

  function automatic prep_kind_e out_kind_of(input int beat);
    if (beat < PREP_T_BEATS) return PREP_TINV;
    if (beat < 2 * PREP_T_BEATS) return PREP_T;
    return in_kind_of(beat - 2 * PREP_T_BEATS);
  endfunction

  function automatic int out_index_of(input int beat);
    if (beat < PREP_T_BEATS) return beat;
    if (beat < 2 * PREP_T_BEATS) return beat - PREP_T_BEATS;
    return in_index_of(beat - 2 * PREP_T_BEATS);
  endfunction

  assert property (@(posedge clk) disable iff (reset) in_valid |-> in_kind == in_kind_of(
      in_beat
  ) && int'(in_index) == in_index_of(
      in_beat
  ) && in_last == (in_beat == PREP_BEATS_QR - 1))
  else
    $error(
        "reduction input beat %0d out of order (kind %0d index %0d)", in_beat, in_kind, in_index
    );

  assert property (@(posedge clk) disable iff (reset) out_valid |-> out_kind == out_kind_of(
      out_beat
  ) && int'(out_index) == out_index_of(
      out_beat
  ) && out_last == (out_beat == PREP_BEATS_LLL - 1))
  else
    $error(
        "reduction output beat %0d out of order (kind %0d index %0d)", out_beat, out_kind, out_index
    );

  assert property (@(posedge clk) disable iff (reset) in_valid && in_beat != 0 |-> in_hdr == in_hdr_held)
  else $error("header changed within an input context");

  assert property (@(posedge clk) disable iff (reset)
      out_valid && out_beat != 0 |-> out_hdr == out_hdr_held && out_status == out_status_held)
  else $error("header or status changed within an output context");

  // ENGINE OUTPUT REGISTERS
  // An engine's output register may take the first beat of its context before its turn, and holds it
  // until the dispatch turns to that engine.
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_output
    int beat;

    always_ff @(posedge clk) begin
      if (reset) beat <= 0;
      else if (engine_valid[engine] && engine_ready[engine]) begin
        beat <= engine_last[engine] ? 0 : beat + 1;
      end
    end

    assert property (@(posedge clk) disable iff (reset)
        engine_valid[engine] && !engine_ready[engine] |=> engine_valid[engine] && $stable(
        {
          engine_kind[engine],
          engine_index[engine],
          engine_last[engine],
          engine_hdr[engine],
          engine_status[engine],
          engine_data[engine]
        }
    ))
    else $error("engine %0d output beat changed while stalled", engine);

    assert property (@(posedge clk) disable iff (reset) engine_ready[engine] |-> out_turn == 1'(engine))
    else $error("engine %0d output released out of its turn", engine);

    assert property (@(posedge clk) disable iff (reset)
        engine_valid[engine] |-> engine_kind[engine] == out_kind_of(
        beat
    ) && int'(engine_index[engine]) == out_index_of(
        beat
    ) && engine_last[engine] == (beat == PREP_BEATS_LLL - 1))
    else $error("engine %0d output beat %0d out of order", engine, beat);
  end

  assert property (@(posedge clk) disable iff (reset)
      out_valid == engine_valid[out_turn] && out_ready == engine_ready[out_turn])
  else $error("reduction output handshake is not that of the engine in turn");

  // SINGULAR BASES
  // A basis counts as singular when a diagonal entry of the input R is 0 or a row of its inverse, taken
  // in codes, has a norm above 1/4, whatever sigma^2. The inverse is found by back substitution.
  logic signed [DATA_W-1:0] r_in[LEVELS][LEVELS];  // [row][column]

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && in_kind == PREP_RCOL) begin
      for (int row = 0; row < LEVELS; row++) r_in[row][in_index] <= in_data[DATA_W*row+:DATA_W];
    end
  end

  function automatic logic singular_basis(input int n);
    real inverse[LEVELS][LEVELS];
    real sum;

    for (int row = 0; row < n; row++) begin
      if (r_in[row][row] == '0) return 1'b1;
    end
    for (int col = 0; col < n; col++) begin
      for (int row = n - 1; row >= 0; row--) begin
        sum = row == col ? 1.0 : 0.0;
        for (int m = row + 1; m < n; m++) sum -= real'(r_in[row][m]) * inverse[m][col];
        inverse[row][col] = sum / real'(r_in[row][row]);
      end
    end
    for (int row = 0; row < n; row++) begin
      sum = 0.0;
      for (int col = 0; col < n; col++) sum += inverse[row][col] * inverse[row][col];
      if (sum * SINGULAR_NORM2 > 1.0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // 6 (n - 1) + 20 C + 48 + U (4 (n - 1) + 25) with U = max(1, ceil(C / 16)) clean-ups
  function automatic int latency_bound(input int n, input int cap);
    int cleanups;
    cleanups = cap <= CLEANUP_SWAPS ? 1 : (cap + CLEANUP_SWAPS - 1) / CLEANUP_SWAPS;
    return 6 * (n - 1) + 20 * cap + 48 + cleanups * (4 * (n - 1) + 25);
  endfunction

  // CONTEXT ORDER
  // Each context leaves with the header it came with, in arrival order.
  mat_hdr_t order_hdr[IN_FLIGHT];
  longint order_first[IN_FLIGHT];
  longint order_last[IN_FLIGHT];
  logic order_singular[IN_FLIGHT];
  int order_bound[IN_FLIGHT];
  logic [ORDER_W-1:0] order_head;
  logic [ORDER_W-1:0] order_tail;
  int order_count;
  longint cycle;
  longint first_in_cycle;
  longint last_stall;
  longint popped_first;  // first input beat of the context that left last
  longint previous_out_last;  // last beat of the context that left last

  always_ff @(posedge clk) begin
    if (reset) begin
      order_head        <= '0;
      order_tail        <= '0;
      order_count       <= 0;
      cycle             <= 0;
      last_stall        <= -1;
      popped_first      <= 0;
      previous_out_last <= -longint'(LLL_LAT_MAX);
    end else begin
      cycle <= cycle + 1;
      if (out_valid && !out_ready) last_stall <= cycle;
      if (in_valid && in_ready && in_beat == 0) first_in_cycle <= cycle;
      if (in_valid && in_ready && in_last) begin
        order_hdr[order_tail] <= in_hdr;
        order_first[order_tail] <= in_beat == 0 ? cycle : first_in_cycle;
        order_last[order_tail] <= cycle;
        order_singular[order_tail] <= singular_basis(levels_of(int'(in_hdr.layers)));
        order_bound[order_tail] <= latency_bound(
            levels_of(int'(in_hdr.layers)), int'(in_hdr.swap_cap)
        );
        order_tail <= order_tail + 1'b1;
      end
      if (out_valid && out_ready && out_last) begin
        order_head <= order_head + 1'b1;
        popped_first <= order_first[order_head];
        previous_out_last <= cycle;
      end
      order_count <= order_count + int'(in_valid && in_ready && in_last) - int'(out_valid && out_ready && out_last);
    end
  end

  assert property (@(posedge clk) disable iff (reset) order_count <= IN_FLIGHT)
  else $error("%0d contexts in the reduction unit", order_count);

  assert property (@(posedge clk) disable iff (reset) out_valid |-> order_count > 0)
  else $error("reduction output beat with no context inside");

  // The error bit may only be added, and only to a context with OVERFLOW, which each engine's checker
  // ties to its causes.
  function automatic mat_hdr_t without_error(input mat_hdr_t hdr);
    mat_hdr_t masked;

    masked = hdr;
    masked.error = 1'b0;
    return masked;
  endfunction

  assert property (@(posedge clk) disable iff (reset) out_valid |-> without_error(
      out_hdr
  ) == without_error(
      order_hdr[order_head]
  ) && (order_hdr[order_head].error -> out_hdr.error) &&
      (out_hdr.error && !order_hdr[order_head].error -> out_status.overflow))
  else $error("context left out of order or with a changed header");

  // RESULT RANGES
  function automatic logic t_in_range(input logic [PREP_W-1:0] data);
    for (int entry = 0; entry < T_ENTRIES; entry++) begin
      if (int'($signed(data[T_W*entry+:T_W])) < -T_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic rcol_ok(input logic [PREP_W-1:0] data, input int col);
    for (int row = 0; row < LEVELS; row++) begin
      if (row == col && data[DATA_W*row+DATA_W-1]) return 1'b0;
      if (row > col && data[DATA_W*row+:DATA_W] != '0) return 1'b0;
    end
    return data[PREP_W-1:LEVELS*DATA_W] == '0;
  endfunction

  assert property (@(posedge clk) disable iff (reset)
      out_valid && (out_kind == PREP_T || out_kind == PREP_TINV) |-> t_in_range(
      out_data
  ))
  else $error("T or Tinv entry outside [-%0d, %0d] in beat %0d", T_MAX, T_MAX, out_beat);

  assert property (@(posedge clk) disable iff (reset) out_valid && out_kind == PREP_RCOL |-> rcol_ok(
      out_data, int'(out_index)
  ))
  else
    $error("reduced R column %0d is not upper triangular with a non-negative diagonal", out_index);

  assert property (@(posedge clk) disable iff (reset)
      out_valid |-> out_status.swaps <= out_hdr.swap_cap &&
      (!out_status.cap_reached || out_status.swaps == out_hdr.swap_cap))
  else $error("status swaps %0d against cap %0d", out_status.swaps, out_hdr.swap_cap);

  // T TIMES T^-1
  // T Tinv = I holds exactly on every context, and both are the identity beyond n.
  int t_out[LEVELS][LEVELS];
  int tinv_out[LEVELS][LEVELS];

  always_ff @(posedge clk) begin
    if (out_valid && out_ready && (out_kind == PREP_T || out_kind == PREP_TINV)) begin
      for (int part = 0; part < T_BEAT_ROWS; part++) begin
        for (int col = 0; col < LEVELS; col++) begin
          if (out_kind == PREP_T) begin
            t_out[T_BEAT_ROWS*int'(out_index)+part][col] <=
                int'($signed(out_data[LEVELS*T_W*part+T_W*col+:T_W]));
          end else begin
            tinv_out[T_BEAT_ROWS*int'(out_index)+part][col] <=
                int'($signed(out_data[LEVELS*T_W*part+T_W*col+:T_W]));
          end
        end
      end
    end
  end

  function automatic logic identity_beyond(input int n);
    for (int row = 0; row < LEVELS; row++) begin
      for (int col = 0; col < LEVELS; col++) begin
        if ((row >= n || col >= n) &&
            (t_out[row][col] != int'(row == col) || tinv_out[row][col] != int'(row == col)))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic inverse_holds();
    longint product;
    for (int row = 0; row < LEVELS; row++) begin
      for (int col = 0; col < LEVELS; col++) begin
        product = 0;
        for (int m = 0; m < LEVELS; m++)
        product += longint'(t_out[row][m]) * longint'(tinv_out[m][col]);
        if (product != longint'(row == col)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  assert property (@(posedge clk) disable iff (reset)
      out_valid && out_ready && out_last |-> identity_beyond(
      levels_of(int'(out_hdr.layers))
  ))
  else $error("T or Tinv is not the identity beyond level %0d", levels_of(int'(out_hdr.layers)));

  assert property (@(posedge clk) disable iff (reset)
      out_valid && out_ready && out_last |-> inverse_holds())
  else $error("T Tinv is not I");

  // SIZE AND LOVASZ CONDITIONS
  // CAP excuses the Lovasz condition, and the size condition only when a group was not made. A
  // singular basis whose context ends with DEGENERATE or OVERFLOW is excused both, and one that ends
  // with neither must meet both. DEGENERATE and OVERFLOW excuse nothing by themselves. The size
  // tolerance is R[j][j] / 2 + 2^-6 R[j][j] + 2 codes, and Lovasz takes
  // 3 b^2 <= 4 (a^2 + c^2) + 2^-6 b^2 + 2^8, which is scaled by 64 below.
  logic signed [DATA_W-1:0] r_out[LEVELS][LEVELS];  // [row][column]

  always_ff @(posedge clk) begin
    if (out_valid && out_ready && out_kind == PREP_RCOL) begin
      for (int row = 0; row < LEVELS; row++) r_out[row][out_index] <= out_data[DATA_W*row+:DATA_W];
    end
  end

  function automatic longint r_entry(input logic [PREP_W-1:0] last_column, input int row,
                                     input int col);
    logic signed [DATA_W-1:0] entry;
    entry = col == LEVELS - 1 ? last_column[DATA_W*row+:DATA_W] : r_out[row][col];
    return longint'(entry);
  endfunction

  function automatic logic size_reduced(input logic [PREP_W-1:0] last_column, input int n);
    longint entry;
    longint diagonal;
    for (int col = 1; col < n; col++) begin
      for (int row = 0; row < col; row++) begin
        entry = r_entry(last_column, row, col);
        diagonal = r_entry(last_column, row, row);
        if (64 * (entry < 0 ? -entry : entry) > 33 * diagonal + 128) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic lovasz_met(input logic [PREP_W-1:0] last_column, input int n);
    longint above;
    longint upper;
    longint lower;
    for (int col = 1; col < n; col++) begin
      above = r_entry(last_column, col - 1, col);
      upper = r_entry(last_column, col - 1, col - 1);
      lower = r_entry(last_column, col, col);
      if (191 * upper * upper > 256 * (above * above + lower * lower) + 16384) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int levels_of(input int layers);
    return layers > MAX_LAYERS ? LEVELS : 2 * layers;
  endfunction

  // A full-rank basis can still reach a limit of the formats, a multiplier or an entry of R, T or T^-1
  // that an update or a group would take out of its range, or more clean-ups than its cap gives. It
  // ends with OVERFLOW and can break a condition. With the plusarg +lll_word_limits a condition that such a
  // context breaks without its excuse is noted and counted instead of failed, so that the tests that
  // build these bases keep every other check. A context reaches a limit when a group is not made or
  // its loop ends on a word limit. A saturated d alone is not one, because R is left whole.
  logic last_column;
  logic out_dropped;
  logic out_limit;
  logic singular;
  logic singular_excused;  // with DEGENERATE or OVERFLOW
  logic size_excused;
  logic lovasz_excused;
  logic known_issue;
  logic word_limits;
  int   contexts_out;
  int   contexts_noted;

  initial begin
    word_limits = $test$plusargs("lll_word_limits");
    contexts_out = 0;
    contexts_noted = 0;
  end

  assign last_column = out_valid && out_ready && out_kind == PREP_RCOL &&
      int'(out_index) == LEVELS - 1;
  assign out_dropped = beat_dropped[out_turn];
  assign out_limit = beat_limit[out_turn];
  assign singular = order_singular[order_head];
  assign singular_excused = singular && (out_status.degenerate || out_status.overflow);
  assign size_excused = singular_excused || out_status.cap_reached && out_dropped;
  assign lovasz_excused = out_status.cap_reached || singular_excused;
  assign known_issue = word_limits && out_limit;

  function automatic string context_text();
    return $sformatf(
        "context %0d (%0d swaps, CAP %0b, OVERFLOW %0b, DEGENERATE %0b, sigma^2 %0d, group dropped %0b, singular %0b)",
        contexts_out,
        out_status.swaps,
        out_status.cap_reached,
        out_status.overflow,
        out_status.degenerate,
        out_hdr.sigma2,
        out_dropped,
        singular
    );
  endfunction

  assert property (@(posedge clk) disable iff (reset)
      last_column && !size_excused && !known_issue |-> size_reduced(
      out_data, levels_of(int'(out_hdr.layers))
  ))
  else $error("tgl_lll_check: %s: size condition broken", context_text());

  assert property (@(posedge clk) disable iff (reset)
      last_column && !lovasz_excused && !known_issue |-> lovasz_met(
      out_data, levels_of(int'(out_hdr.layers))
  ))
  else $error("tgl_lll_check: %s: Lovasz condition broken", context_text());

  // The counts start in the initial block and are never reset, so they name a context as the monitor
  // does, and they are written in plain always blocks because Verilator refuses a variable that both
  // an initial block and an always_ff block write.
  always @(posedge clk) begin
    if (!reset && out_valid && out_ready && out_last) contexts_out <= contexts_out + 1;
  end

  always @(posedge clk) begin
    logic size_broken;
    logic lovasz_broken;
    if (!reset && last_column && known_issue) begin
      size_broken   = !size_excused && !size_reduced(out_data, levels_of(int'(out_hdr.layers)));
      lovasz_broken = !lovasz_excused && !lovasz_met(out_data, levels_of(int'(out_hdr.layers)));
      if (size_broken)
        $display(
            "tgl_lll_check: %s: size condition broken, noted at a limit of the formats (+lll_word_limits)",
            context_text()
        );
      if (lovasz_broken)
        $display(
            "tgl_lll_check: %s: Lovasz condition broken, noted at a limit of the formats (+lll_word_limits)",
            context_text()
        );
      if (size_broken || lovasz_broken) contexts_noted <= contexts_noted + 1;
    end
  end

  final begin
    if (word_limits)
      $display(
          "tgl_lll_check: %0d contexts noted with a broken condition at a format limit (+lll_word_limits)",
          contexts_noted
      );
  end

  // LATENCY
  // A context whose output was never stalled since the previous context began to arrive leaves within
  // the bound of its n and cap, or at most one unload after the previous context when that one held
  // it back.
  logic latency_clean;

  assign latency_clean = last_stall < popped_first;

  assert property (@(posedge clk) disable iff (reset)
      out_valid && out_ready && out_last && latency_clean |->
      cycle - order_last[order_head] <= longint'(order_bound[order_head]) ||
      cycle - previous_out_last <= longint'(PREP_BEATS_LLL))
  else
    $error(
        "context left %0d cycles after its last beat came in, above its bound of %0d",
        $sampled(
            cycle
        ) - $sampled(
            order_last[order_head]
        ),
        $sampled(
            order_bound[order_head]
        )
    );

  // COVERAGE
  cover property (@(posedge clk) out_valid && !out_ready);
  cover property (@(posedge clk) in_valid && !in_ready);
  cover property (@(posedge clk) out_valid && out_last && out_status.cap_reached);
  cover property (@(posedge clk) out_valid && out_last && out_status.overflow);
  cover property (@(posedge clk) out_valid && out_last && out_status.degenerate);
  cover property (@(posedge clk) disable iff (reset) out_valid && out_ready && out_last && latency_clean);
  cover property (@(posedge clk) out_valid && out_last && out_status.cap_reached && out_status.degenerate);
  cover property (@(posedge clk) disable iff (reset)
      out_valid && out_last && singular && !out_status.degenerate && !out_status.overflow);

endmodule

// The flags of each output register's context are read from the clean-up checks inside u_lll_check,
// because a bound checker has no output that another can connect to.
bind tgl_lll tgl_lll_result_check u_lll_result_check (
    .clk(clk),
    .rst_n(rst_n),
    .dp_reset(ctl.dp_reset),
    .in_valid(prep_in.valid),
    .in_ready(prep_in.ready),
    .in_last(prep_in.last),
    .in_kind(prep_in.kind),
    .in_index(prep_in.index),
    .in_hdr(prep_in.hdr),
    .in_data(prep_in.data),
    .out_valid(prep_out.valid),
    .out_ready(prep_out.ready),
    .out_last(prep_out.last),
    .out_kind(prep_out.kind),
    .out_index(prep_out.index),
    .out_hdr(prep_out.hdr),
    .out_status(prep_out.status),
    .out_data(prep_out.data),
    .engine_valid(out_valid),
    .engine_ready(out_ready),
    .engine_last(out_last),
    .engine_kind({out_kind[1], out_kind[0]}),
    .engine_index({out_index[1], out_index[0]}),
    .engine_hdr({out_hdr[1], out_hdr[0]}),
    .engine_status({out_status[1], out_status[0]}),
    .engine_data({out_data[1], out_data[0]}),
    .out_turn(out_turn),
    .beat_dropped(u_lll_check.beat_dropped),
    .beat_limit(u_lll_check.beat_limit)
);
