// State arrays of one reduction engine with their swap loop, write-back and unload multiplexer.
module tgl_lll_core
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic                          clk,
    input  logic                          reset,
    input  logic                          take,
    input  logic                          first_beat,
    input  prep_kind_e                    in_kind,
    input  logic        [            3:0] in_index,
    input  logic        [DIM*RECIP_W-1:0] in_data,         // R column or reciprocals
    input  logic                          loop_start,
    input  logic        [    COUNT_W-1:0] n,
    input  logic        [      CAP_W-1:0] cap,
    output logic                          done,
    output lll_status_t                   status,
    output logic                          clean,
    input  logic                          clean_end,
    input  logic                          clean_overflow,
    output logic                          mark_error,
    output logic                          log_valid,
    input  logic                          log_ready,
    output logic        [      DIM_W-1:0] log_k,
    output word_t                         log_cg,
    output word_t                         log_sg,
    input  logic                          group_we,
    input  logic        [      DIM_W-1:0] group_j,
    input  lmat_t                         group_r,
    input  tmat_t                         group_t,
    input  tvec_t                         group_tinv_row,
    output lmat_t                         r_mat,
    output tmat_t                         t_mat,
    output tmat_t                         tinv_mat,
    output recip_vec_t                    recip,
    input  logic                          unload_take,
    input  prep_kind_e                    unload_kind,
    input  logic        [      DIM_W-1:0] unload_part,
    input  qrow_t                         unload_data,
    output logic        [     PREP_W-1:0] out_data
);

  localparam int T_BEAT_ROWS = PREP_W / (DIM * T_W);
  localparam int T_ROW_W = DIM * T_W;

  rvec_t d;

  // LOOP
  logic reduce_we;
  logic [DIM_W-1:0] reduce_k;
  lvec_t reduce_r_col;
  tvec_t reduce_t_col;
  tvec_t reduce_tinv_row;
  logic swap_we;
  logic [DIM_W-1:0] swap_k;
  lvec_t swap_r_left;
  lvec_t swap_r_right;
  lvec_t swap_r_upper;
  lvec_t swap_r_lower;
  tvec_t swap_t_left;
  tvec_t swap_t_right;
  tvec_t swap_tinv_upper;
  tvec_t swap_tinv_lower;
  word_t swap_d_upper;
  word_t swap_d_lower;
  logic recip_we;
  logic [DIM_W-1:0] recip_k;
  logic [RECIP_W-1:0] recip_upper;
  logic [RECIP_W-1:0] recip_lower;

  tgl_lll_loop u_loop (
      .clk            (clk),
      .reset          (reset),
      .start          (loop_start),
      .n              (n),
      .cap            (cap),
      .r              (r_mat),
      .t              (t_mat),
      .tinv           (tinv_mat),
      .recip          (recip),
      .d              (d),
      .done           (done),
      .status         (status),
      .clean          (clean),
      .clean_end      (clean_end),
      .clean_overflow (clean_overflow),
      .mark_error     (mark_error),
      .reduce_we      (reduce_we),
      .reduce_k       (reduce_k),
      .reduce_r_col   (reduce_r_col),
      .reduce_t_col   (reduce_t_col),
      .reduce_tinv_row(reduce_tinv_row),
      .swap_we        (swap_we),
      .swap_k         (swap_k),
      .swap_r_left    (swap_r_left),
      .swap_r_right   (swap_r_right),
      .swap_r_upper   (swap_r_upper),
      .swap_r_lower   (swap_r_lower),
      .swap_t_left    (swap_t_left),
      .swap_t_right   (swap_t_right),
      .swap_tinv_upper(swap_tinv_upper),
      .swap_tinv_lower(swap_tinv_lower),
      .swap_d_upper   (swap_d_upper),
      .swap_d_lower   (swap_d_lower),
      .recip_we       (recip_we),
      .recip_k        (recip_k),
      .recip_upper    (recip_upper),
      .recip_lower    (recip_lower),
      .log_valid      (log_valid),
      .log_ready      (log_ready),
      .log_k          (log_k),
      .log_cg         (log_cg),
      .log_sg         (log_sg)
  );

  // STATE ARRAYS
  for (genvar row = 0; row < DIM; row++) begin : g_row
    for (genvar col = 0; col < DIM; col++) begin : g_col
      lword_t r_word;
      tint_t  t_word;
      tint_t  tinv_word;

      always_ff @(posedge clk) begin
        if (take && in_kind == PREP_RCOL && in_index == 4'(col)) begin
          r_word <= lword_t'($signed(in_data[DATA_W*row+:DATA_W]));
        end else if (reduce_we && reduce_k == DIM_W'(col) && row < col) begin
          r_word <= reduce_r_col[row];
        end else if (swap_we && row < int'(swap_k) - 1) begin
          if (swap_k - 1'b1 == DIM_W'(col)) r_word <= swap_r_left[row];
          else if (swap_k == DIM_W'(col)) r_word <= swap_r_right[row];
        end else if (swap_we && col >= int'(swap_k) - 1 && col < int'(n)) begin
          if (swap_k - 1'b1 == DIM_W'(row)) r_word <= swap_r_upper[col];
          else if (swap_k == DIM_W'(row)) r_word <= swap_r_lower[col];
        end else if (group_we && row <= int'(group_j) && col > int'(group_j) && col < int'(n)) begin
          r_word <= group_r[row][col];
        end
      end

      always_ff @(posedge clk) begin
        if (first_beat) begin
          t_word <= tint_t'(row == col);
        end else if (reduce_we && reduce_k == DIM_W'(col)) begin
          t_word <= reduce_t_col[row];
        end else if (swap_we && swap_k - 1'b1 == DIM_W'(col)) begin
          t_word <= swap_t_left[row];
        end else if (swap_we && swap_k == DIM_W'(col)) begin
          t_word <= swap_t_right[row];
        end else if (group_we && col > int'(group_j) && col < int'(n)) begin
          t_word <= group_t[row][col];
        end
      end

      always_ff @(posedge clk) begin
        if (first_beat) begin
          tinv_word <= tint_t'(row == col);
        end else if (reduce_we && reduce_k - 1'b1 == DIM_W'(row)) begin
          tinv_word <= reduce_tinv_row[col];
        end else if (swap_we && swap_k - 1'b1 == DIM_W'(row)) begin
          tinv_word <= swap_tinv_upper[col];
        end else if (swap_we && swap_k == DIM_W'(row)) begin
          tinv_word <= swap_tinv_lower[col];
        end else if (group_we && group_j == DIM_W'(row)) begin
          tinv_word <= group_tinv_row[col];
        end
      end

      assign r_mat[row][col] = r_word;
      assign t_mat[row][col] = t_word;
      assign tinv_mat[row][col] = tinv_word;
    end

    logic [RECIP_W-1:0] recip_word;

    always_ff @(posedge clk) begin
      if (take && in_kind == PREP_DIAG && in_index == 4'd0) begin
        recip_word <= in_data[RECIP_W*row+:RECIP_W];
      end else if (recip_we && recip_k - 1'b1 == DIM_W'(row)) begin
        recip_word <= recip_upper;
      end else if (recip_we && recip_k == DIM_W'(row)) begin
        recip_word <= recip_lower;
      end
    end

    assign recip[row] = recip_word;

    word_t d_word;

    always_ff @(posedge clk) begin
      if (take && in_kind == PREP_DIAG && in_index == 4'd1) begin
        d_word <= in_data[DATA_W*row+:DATA_W];
      end else if (swap_we && swap_k - 1'b1 == DIM_W'(row)) begin
        d_word <= swap_d_upper;
      end else if (swap_we && swap_k == DIM_W'(row)) begin
        d_word <= swap_d_lower;
      end
    end

    assign d[row] = d_word;
  end

  // UNLOAD
  // The Q rows come from the Q store, which reads the row that unload_part names. R leaves as the low
  // 16 bits of its words.
  logic [PREP_W-1:0] unload_beat;

  always_comb begin
    unload_beat = '0;
    case (unload_kind)
      PREP_TINV: begin
        for (int row = 0; row < T_BEAT_ROWS; row++) begin
          unload_beat[T_ROW_W*row+:T_ROW_W] = tinv_mat[DIM_W'(T_BEAT_ROWS*unload_part+row)];
        end
      end
      PREP_T: begin
        for (int row = 0; row < T_BEAT_ROWS; row++) begin
          unload_beat[T_ROW_W*row+:T_ROW_W] = t_mat[DIM_W'(T_BEAT_ROWS*unload_part+row)];
        end
      end
      PREP_DIAG: begin
        if (unload_part[0]) unload_beat[DIM*DATA_W-1:0] = d;
        else unload_beat[DIM*RECIP_W-1:0] = recip;
      end
      PREP_RCOL: begin
        for (int row = 0; row < DIM; row++) begin
          unload_beat[DATA_W*row+:DATA_W] = r_mat[row][unload_part][DATA_W-1:0];
        end
      end
      default: unload_beat = unload_data;
    endcase
  end

  always_ff @(posedge clk) begin
    if (unload_take) out_data <= unload_beat;
  end

endmodule
