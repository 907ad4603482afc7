// One lattice reduction engine with its control, header, Q rotation and Q store around its core.
module tgl_lll_engine
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic                      clk,
    input  logic                      reset,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  prep_kind_e                in_kind,
    input  logic        [        3:0] in_index,
    input  logic                      in_last,
    input  mat_hdr_t                  in_hdr,
    input  logic        [ PREP_W-1:0] in_data,
    output logic                      out_valid,
    input  logic                      out_ready,
    output prep_kind_e                out_kind,
    output logic        [        3:0] out_index,
    output logic                      out_last,
    output mat_hdr_t                  out_hdr,
    output lll_status_t               out_status,
    output logic        [ PREP_W-1:0] out_data,
    output logic                      final_start,
    input  logic                      final_done,
    input  logic                      final_overflow,
    input  logic                      final_degenerate,
    input  logic                      group_we,
    input  logic        [  DIM_W-1:0] group_j,
    input  lmat_t                     group_r,
    input  tmat_t                     group_t,
    input  tvec_t                     group_tinv_row,
    output logic        [COUNT_W-1:0] n,
    output lmat_t                     r_mat,
    output tmat_t                     t_mat,
    output tmat_t                     tinv_mat,
    output recip_vec_t                recip
);

  localparam int T_BEAT_ROWS = PREP_W / (DIM * T_W);
  localparam int T_BEATS = DIM / T_BEAT_ROWS;
  localparam int DIAG_BEATS = 2;
  localparam int HALF_W = PREP_W / 2;
  localparam int SELECT_LOW = 0;  // copies of skid_valid by the ports they select
  localparam int SELECT_HIGH = 1;
  localparam int SELECT_FIELDS = 2;
  localparam int SELECT_COPIES = 3;

  typedef enum logic [2:0] {
    ENGINE_IDLE   = 3'd0,
    ENGINE_LOAD   = 3'd1,
    ENGINE_LOOP   = 3'd2,
    ENGINE_FINAL  = 3'd3,
    ENGINE_DRAIN  = 3'd4,
    ENGINE_UNLOAD = 3'd5,
    ENGINE_CLEAN  = 3'd6
  } engine_state_e;

  engine_state_e state;
  logic load_open;
  logic take;
  logic first_beat;
  prep_kind_e unload_kind;  // next beat to unload
  logic [DIM_W-1:0] unload_part;
  logic unload_first;
  logic unload_last;
  logic unload_take;
  logic unload_open;  // the output register has room for a take
  logic main_valid;  // output register, out_data in the core
  logic skid_valid;
  mat_hdr_t hdr;
  logic loop_start;
  logic loop_done;
  logic qrot_busy;
  lll_status_t loop_status;
  logic clean;
  logic clean_end;
  logic clean_overflow;
  logic clean_dropped;  // a group of a clean-up was not made
  logic clean_degenerate;
  logic mark_error;

  // LOAD
  assign in_ready = load_open;
  assign take = in_valid && load_open;
  assign first_beat = take && state == ENGINE_IDLE;

  always_ff @(posedge clk) begin
    if (first_beat) hdr <= in_hdr;
  end

  // BEAT REGISTER
  // Beats reach the core and the Q store a cycle after they are taken, to keep the decode and the wire
  // from the ports off the blocks' own input paths. The loop reads R no earlier than a cycle after
  // loop_start, and the Q rotation reads its rows no earlier than two cycles after the last beat.
  logic beat_take;
  logic beat_first;
  logic beat_q_we;
  prep_kind_e beat_kind;
  logic [3:0] beat_index;
  logic [PREP_W-1:0] beat_data;

  always_ff @(posedge clk) begin
    if (reset) begin
      beat_take  <= 1'b0;
      beat_first <= 1'b0;
      beat_q_we  <= 1'b0;
    end else begin
      beat_take  <= take;
      beat_first <= first_beat;
      beat_q_we  <= take && in_kind == PREP_QROW;
    end
  end

  always_ff @(posedge clk) begin
    beat_kind  <= in_kind;
    beat_index <= in_index;
    beat_data  <= in_data;
  end

  assign n = (hdr.layers > LAYER_W'(MAX_LAYERS)) ? COUNT_W'(DIM) : COUNT_W'({hdr.layers, 1'b0});

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (reset) begin
      state       <= ENGINE_IDLE;
      load_open   <= 1'b1;
      loop_start  <= 1'b0;
      final_start <= 1'b0;
    end else begin
      loop_start  <= take && in_kind == PREP_RCOL && in_index == 4'(DIM - 1);
      final_start <= 1'b0;
      if (take && in_last) load_open <= 1'b0;
      case (state)
        ENGINE_IDLE:  if (take) state <= ENGINE_LOAD;
        ENGINE_LOAD:  if (loop_start) state <= ENGINE_LOOP;
        ENGINE_LOOP: begin
          if (loop_done) begin
            state <= ENGINE_FINAL;
            final_start <= 1'b1;
          end else if (clean) begin
            state <= ENGINE_CLEAN;
            final_start <= 1'b1;
          end
        end
        ENGINE_CLEAN: if (clean_end) state <= ENGINE_LOOP;
        ENGINE_FINAL: begin
          if (final_done && !final_start) begin
            state <= (!load_open && !qrot_busy) ? ENGINE_UNLOAD : ENGINE_DRAIN;
          end
        end
        ENGINE_DRAIN: if (!load_open && !qrot_busy) state <= ENGINE_UNLOAD;
        ENGINE_UNLOAD: begin
          if (unload_take && unload_last) begin
            state     <= ENGINE_IDLE;
            load_open <= 1'b1;
          end
        end
        default:      state <= ENGINE_IDLE;
      endcase
    end
  end

  // CLEAN-UP
  // The end of a clean-up goes to the core from a flop, and the engine stays in its clean-up state
  // until then, so the core has dropped clean when the loop state looks at it again.
  always_ff @(posedge clk) begin
    if (reset) begin
      clean_end        <= 1'b0;
      clean_dropped    <= 1'b0;
      clean_degenerate <= 1'b0;
    end else begin
      clean_end <= state == ENGINE_CLEAN && final_done && !final_start && !clean_end;
      if (first_beat) begin
        clean_dropped    <= 1'b0;
        clean_degenerate <= 1'b0;
      end else if (clean_end) begin
        if (clean_overflow) clean_dropped <= 1'b1;
        if (final_degenerate) clean_degenerate <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ENGINE_CLEAN && final_done) clean_overflow <= final_overflow;
  end

  // CORE
  // The state arrays stay in one module with the swap loop and the unload multiplexer, so that their
  // widest buses never cross the edge of a block.
  logic log_valid;
  logic log_ready;
  logic [DIM_W-1:0] log_k;
  word_t log_cg;
  word_t log_sg;
  logic [DIM_W-1:0] unload_row;
  qrow_t store_row;
  qrow_t unload_data;
  logic [PREP_W-1:0] main_data;

  tgl_lll_core u_core (
      .clk           (clk),
      .reset         (reset),
      .take          (beat_take),
      .first_beat    (beat_first),
      .in_kind       (beat_kind),
      .in_index      (beat_index),
      .in_data       (beat_data[DIM*RECIP_W-1:0]),
      .loop_start    (loop_start),
      .n             (n),
      .cap           (hdr.swap_cap),
      .done          (loop_done),
      .status        (loop_status),
      .clean         (clean),
      .clean_end     (clean_end),
      .clean_overflow(clean_overflow),
      .mark_error    (mark_error),
      .log_valid     (log_valid),
      .log_ready     (log_ready),
      .log_k         (log_k),
      .log_cg        (log_cg),
      .log_sg        (log_sg),
      .group_we      (group_we),
      .group_j       (group_j),
      .group_r       (group_r),
      .group_t       (group_t),
      .group_tinv_row(group_tinv_row),
      .r_mat         (r_mat),
      .t_mat         (t_mat),
      .tinv_mat      (tinv_mat),
      .recip         (recip),
      .unload_take   (unload_take),
      .unload_kind   (unload_kind),
      .unload_part   (unload_part),
      .unload_data   (unload_data),
      .out_data      (main_data)
  );

  // Q ROWS
  qrow_t q_in;

  always_comb begin
    for (int col = 0; col < Q_COLS; col++) q_in[col] = beat_data[DATA_W*col+:DATA_W];
  end

  // The Q rows are a unit of their own beside the rotation, to keep each under the size that is laid
  // out whole.
  logic                     apply_valid;
  logic  [       DIM_W-1:0] apply_k;
  logic  [   Q_CHUNK_W-1:0] apply_chunk;
  word_t [Q_CHUNK_COLS-1:0] apply_upper;
  word_t [Q_CHUNK_COLS-1:0] apply_lower;
  logic  [       DIM_W-1:0] operand_k;
  logic  [   Q_CHUNK_W-1:0] operand_chunk;
  word_t [Q_CHUNK_COLS-1:0] operand_upper;
  word_t [Q_CHUNK_COLS-1:0] operand_lower;

  tgl_lll_qrot u_qrot (
      .clk          (clk),
      .reset        (reset),
      .clear        (beat_first),
      .loaded       (!load_open),
      .log_valid    (log_valid),
      .log_ready    (log_ready),
      .log_k        (log_k),
      .log_cg       (log_cg),
      .log_sg       (log_sg),
      .busy         (qrot_busy),
      .operand_k    (operand_k),
      .operand_chunk(operand_chunk),
      .operand_upper(operand_upper),
      .operand_lower(operand_lower),
      .apply_valid  (apply_valid),
      .apply_k      (apply_k),
      .apply_chunk  (apply_chunk),
      .apply_upper  (apply_upper),
      .apply_lower  (apply_lower)
  );

  tgl_lll_qstore u_qstore (
      .clk          (clk),
      .q_we         (beat_q_we),
      .q_row        (beat_index),
      .q_data       (q_in),
      .apply_valid  (apply_valid),
      .apply_k      (apply_k),
      .apply_chunk  (apply_chunk),
      .apply_upper  (apply_upper),
      .apply_lower  (apply_lower),
      .operand_k    (operand_k),
      .operand_chunk(operand_chunk),
      .operand_upper(operand_upper),
      .operand_lower(operand_lower),
      .unload_row   (unload_row),
      .unload_data  (store_row)
  );

  // UNLOAD
  // The next beat is counted by its kind and index, so the array multiplexer is selected straight from
  // flops. A take depends on the state and unload_open alone, because the core's output register has a
  // skid entry behind it, so out_ready never reaches the core's unload_take.
  prep_kind_e next_kind;
  logic [DIM_W-1:0] next_part;
  lll_status_t status;
  mat_hdr_t unload_hdr;

  assign unload_first = unload_kind == PREP_TINV && unload_part == '0;
  assign unload_last  = unload_kind == PREP_QROW && unload_part == DIM_W'(DIM - 1);
  assign unload_take  = state == ENGINE_UNLOAD && unload_open;

  always_comb begin
    next_kind = unload_kind;
    next_part = unload_part + 1'b1;
    case (unload_kind)
      PREP_TINV: begin
        if (unload_part == DIM_W'(T_BEATS - 1)) begin
          next_kind = PREP_T;
          next_part = '0;
        end
      end
      PREP_T: begin
        if (unload_part == DIM_W'(T_BEATS - 1)) begin
          next_kind = PREP_DIAG;
          next_part = '0;
        end
      end
      PREP_DIAG: begin
        if (unload_part == DIM_W'(DIAG_BEATS - 1)) begin
          next_kind = PREP_RCOL;
          next_part = '0;
        end
      end
      PREP_RCOL: if (unload_part == DIM_W'(DIM - 1)) next_kind = PREP_QROW;
      default:   if (unload_part == DIM_W'(DIM - 1)) next_kind = PREP_TINV;
    endcase
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      unload_kind <= PREP_TINV;
      unload_part <= '0;
      unload_row  <= DIM_W'(1);
    end else if (unload_take) begin
      unload_kind <= next_kind;
      unload_part <= next_part;
      unload_row  <= next_part + 1'b1;
    end
  end

  // Q ROW REGISTER
  // The store is read a beat ahead at unload_part + 1, which is the row of the next Q beat after
  // RCOL 15 and after every Q beat but the last. The row then crosses the die in a cycle of its own and
  // reaches the core from flops. The store is final before the unload starts.
  always_ff @(posedge clk) begin
    if (unload_take) unload_data <= store_row;
  end

  // A group dropped in a clean-up or in the final size reduction leaves R short of size reduction,
  // and a saturated d leaves the displacement wrong, so the context is marked in error as a framing
  // error of its matrix is.
  always_comb begin
    unload_hdr = hdr;
    unload_hdr.error = hdr.error || final_overflow || clean_dropped || mark_error;
  end

  always_comb begin
    status = loop_status;
    status.overflow = loop_status.overflow || final_overflow || clean_dropped;
    status.degenerate = loop_status.degenerate || final_degenerate || clean_degenerate;
  end

  // OUTPUT REGISTER
  // The skid entry copies the main entry in every cycle in which it is empty, and it keeps the copy
  // when a take replaces a beat that out_ready did not accept. The take waits while the skid entry is
  // full. The first beat of a context also waits for an empty main entry, so that a beat of the
  // context before never shows after it.
  //
  // unload_open is its own register rather than a decode of skid_valid, because skid_valid enables
  // some 650 flops and its tree would sit on the path to the core. The port multiplexers take three
  // further copies for the same reason, and these are kept because synthesis would join them.
  logic main_next;
  logic skid_next;
  logic first_next;
  (* keep *) logic [SELECT_COPIES-1:0] skid_select;  // equal to skid_valid
  prep_kind_e main_kind;
  logic [3:0] main_index;
  logic main_last;
  mat_hdr_t main_hdr;
  lll_status_t main_status;
  prep_kind_e skid_kind;
  logic [3:0] skid_index;
  logic skid_last;
  mat_hdr_t skid_hdr;
  lll_status_t skid_status;
  logic [PREP_W-1:0] skid_data;

  assign main_next  = unload_take || (main_valid && (skid_valid || !out_ready));
  assign skid_next  = (skid_valid || (unload_take && main_valid)) && !out_ready;
  assign first_next = unload_take ? next_kind == PREP_TINV && next_part == '0 : unload_first;

  always_ff @(posedge clk) begin
    if (reset) begin
      unload_open <= 1'b1;
      main_valid  <= 1'b0;
      skid_valid  <= 1'b0;
    end else begin
      unload_open <= !skid_next && !(main_next && first_next);
      main_valid  <= main_next;
      skid_valid  <= skid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) skid_select <= '0;
    else skid_select <= {SELECT_COPIES{skid_next}};
  end

  always_ff @(posedge clk) begin
    if (unload_take) begin
      main_kind   <= unload_kind;
      main_index  <= 4'(unload_part);
      main_last   <= unload_last;
      main_hdr    <= unload_hdr;
      main_status <= status;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid) begin
      skid_kind   <= main_kind;
      skid_index  <= main_index;
      skid_last   <= main_last;
      skid_hdr    <= main_hdr;
      skid_status <= main_status;
      skid_data   <= main_data;
    end
  end

  assign out_valid = main_valid || skid_valid;
  assign out_kind = skid_select[SELECT_FIELDS] ? skid_kind : main_kind;
  assign out_index = skid_select[SELECT_FIELDS] ? skid_index : main_index;
  assign out_last = skid_select[SELECT_FIELDS] ? skid_last : main_last;
  assign out_hdr = skid_select[SELECT_FIELDS] ? skid_hdr : main_hdr;
  assign out_status = skid_select[SELECT_FIELDS] ? skid_status : main_status;
  assign out_data[HALF_W-1:0] =
      skid_select[SELECT_LOW] ? skid_data[HALF_W-1:0] : main_data[HALF_W-1:0];
  assign out_data[PREP_W-1:HALF_W] =
      skid_select[SELECT_HIGH] ? skid_data[PREP_W-1:HALF_W] : main_data[PREP_W-1:HALF_W];

endmodule
