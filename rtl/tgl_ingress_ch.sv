// Channel ingress: claims each matrix's context, sorts its layers by column norm and feeds QR.
module tgl_ingress_ch
  import tgl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic flush,
    input logic s_ch_tvalid,
    output logic s_ch_tready,
    input logic [AXIS_W-1:0] s_ch_tdata,
    input logic s_ch_tlast,
    tgl_job_if.client job,
    tgl_ctx_ch_if.ingress ctx,
    tgl_mat_if.source mat,
    tgl_ch_rows_if.ingress rows,
    output logic matrix_in,
    output logic early_last,
    output logic late_last,
    output logic [JOB_SEQ_W-1:0] job_seq,  // job whose beats the side takes next
    output wait_e waiting  // WAIT_S_CH, WAIT_CTX or WAIT_NONE
);

  localparam int ROWS = MAX_PORTS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int NROWS_W = ROW_W + 1;
  localparam int BUFFERS = 2;
  localparam int WORD_W = 2 * DATA_W;
  localparam int SQUARE_W = 2 * DATA_W - 1;  // (-2^15)^2 = 2^30
  localparam int PAIR_W = SQUARE_W + 1;
  localparam int NORM_W = PAIR_W + ROW_W;
  localparam int INDEX_W = $clog2(MAX_LAYERS);
  localparam int KEY_W = 1 + NORM_W + INDEX_W;
  localparam int ISQRT_IN_W = DATA_W + SIGMA2_FRAC;
  localparam int ISQRT_OUT_W = ISQRT_IN_W / 2;

  typedef logic [MAX_LAYERS-1:0][WORD_W-1:0] row_t;

  typedef enum logic [1:0] {
    RX_HEADER,
    RX_ROWS,
    RX_DROP
  } rx_state_e;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_FULL
  } buf_state_e;

  logic reset;
  logic live;

  assign reset = !rst_n || dp_reset;
  assign live  = rst_n && !dp_reset;

  // JOB WALK
  logic                 walk_active;
  logic                 walk_bank;
  logic [  LAYER_W-1:0] walk_layers;
  logic [   PORT_W-1:0] walk_ports;
  mod_e                 walk_modulation;
  logic [    CAP_W-1:0] walk_swap_cap;
  logic [   SLOT_W-1:0] walk_slot;
  logic [    PRB_W-1:0] walk_prb;
  logic [    PRB_W-1:0] walk_left;  // PRBs of the job after walk_prb
  logic [JOB_SEQ_W-1:0] walk_seq;
  logic                 job_take;
  logic                 job_skip;
  logic                 header_fire;
  logic                 walk_done;

  assign job_take = !walk_active && job.valid;
  assign job_skip = job_take && (job.desc.pass == PASS_RESCORE);
  assign walk_done = header_fire && (walk_left == '0);
  assign job.advance = job_skip || walk_done;

  always_ff @(posedge clk) begin
    if (reset) begin
      walk_active <= 1'b0;
      walk_seq <= '0;
    end else begin
      if (job_take && !job_skip) begin
        walk_active <= 1'b1;
      end else if (walk_done) begin
        walk_active <= 1'b0;
      end
      if (job_skip || walk_done) begin
        walk_seq <= walk_seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      walk_bank <= job.desc.bank;
      walk_layers <= job.desc.layers;
      walk_ports <= job.desc.ports;
      walk_modulation <= job.desc.modulation;
      walk_swap_cap <= job.desc.swap_cap;
      walk_slot <= job.slot;
      walk_prb <= job.desc.first_prb;
      walk_left <= job.desc.prb_count - 1'b1;
    end else if (header_fire) begin
      walk_prb  <= walk_prb + 1'b1;
      walk_left <= walk_left - 1'b1;
    end
  end

  // CONTEXT CLAIM
  assign ctx.bank  = walk_bank;
  assign ctx.prb   = walk_prb;
  assign ctx.owner = walk_slot;
  assign ctx.claim = header_fire;

  // BUFFER STATE
  buf_state_e                 buf_state   [BUFFERS];
  mat_hdr_t                   buf_hdr     [BUFFERS];
  logic       [  NROWS_W-1:0] buf_rows    [BUFFERS];  // rows received, later rows read as zero
  logic       [JOB_SEQ_W-1:0] buf_seq     [BUFFERS];
  logic       [  BUFFERS-1:0] buf_sorted;
  logic       [  BUFFERS-1:0] buf_sigma;
  logic       [  BUFFERS-1:0] buf_inv;

  // RECEIVE
  rx_state_e                  rx_state;
  logic       [    ROW_W-1:0] rx_row;
  logic                       write_buf;
  logic                       read_buf;
  logic                       row_fire;
  logic                       row_room;
  logic                       drop_fire;
  logic                       take_header;
  logic                       out_busy;
  logic                       out_buf;
  logic       [  NROWS_W-1:0] out_row;
  logic                       matrix_end;
  logic                       last_row;
  row_t                       row_masked;

  // A buffer is handed back when its output starts, so the next matrix may overwrite a row only
  // after the output register has taken it.
  assign row_room = !(out_busy && (out_buf == write_buf) && (out_row <= NROWS_W'(rx_row)));
  assign take_header = walk_active && (buf_state[write_buf] == BUF_FREE) && ctx.is_free;

  always_comb begin
    s_ch_tready = 1'b0;
    if (live) begin
      if (flush) begin
        s_ch_tready = 1'b1;
      end else begin
        case (rx_state)
          RX_HEADER: s_ch_tready = take_header;
          RX_ROWS:   s_ch_tready = row_room;
          default:   s_ch_tready = 1'b1;
        endcase
      end
    end
  end

  assign header_fire = s_ch_tvalid && s_ch_tready && !flush && (rx_state == RX_HEADER);
  assign row_fire = s_ch_tvalid && s_ch_tready && !flush && (rx_state == RX_ROWS);
  assign drop_fire = s_ch_tvalid && s_ch_tready && !flush && (rx_state == RX_DROP);
  assign last_row = rx_row == ROW_W'(ROWS - 1);
  assign matrix_end = (header_fire && s_ch_tlast) || (row_fire && (s_ch_tlast || last_row));

  // Ports at or above P and layers at or above L are zeroed before they reach norms or buffers.
  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if ((PORT_W'(rx_row) < buf_hdr[write_buf].ports)
          && (LAYER_W'(layer) < buf_hdr[write_buf].layers)) begin
        row_masked[layer] = s_ch_tdata[WORD_W*layer+:WORD_W];
      end else begin
        row_masked[layer] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      rx_state <= RX_HEADER;
      rx_row <= '0;
      write_buf <= 1'b0;
    end else begin
      case (rx_state)
        RX_HEADER: begin
          if (header_fire && !s_ch_tlast) begin
            rx_state <= RX_ROWS;
          end
          rx_row <= '0;
        end
        RX_ROWS: begin
          if (row_fire) begin
            rx_row <= rx_row + 1'b1;
            if (last_row) begin
              rx_state <= s_ch_tlast ? RX_HEADER : RX_DROP;
            end else if (s_ch_tlast) begin
              rx_state <= RX_HEADER;
            end
          end
        end
        default: begin
          if (drop_fire && s_ch_tlast) begin
            rx_state <= RX_HEADER;
          end
        end
      endcase
      if (matrix_end) begin
        write_buf <= !write_buf;
      end
    end
  end

  // ROW STORAGE
  assign rows.write = row_fire;
  assign rows.write_buf = write_buf;
  assign rows.write_row = rx_row;
  assign rows.write_data = row_masked;

  // FRAMING EVENTS
  always_ff @(posedge clk) begin
    if (reset) begin
      matrix_in  <= 1'b0;
      early_last <= 1'b0;
      late_last  <= 1'b0;
    end else begin
      matrix_in  <= header_fire;
      early_last <= (header_fire || (row_fire && !last_row)) && s_ch_tlast;
      late_last  <= row_fire && last_row && !s_ch_tlast;
    end
  end

  // COLUMN NORMS
  logic                                entry_valid;
  logic                                entry_first;
  logic                                entry_last;
  logic                                entry_buf;
  row_t                                entry_row;
  logic                                square_valid;
  logic                                square_first;
  logic                                square_last;
  logic                                square_buf;
  logic [MAX_LAYERS-1:0][SQUARE_W-1:0] square_re;
  logic [MAX_LAYERS-1:0][SQUARE_W-1:0] square_im;
  logic                                norm_done;
  logic                                norm_buf;
  logic [MAX_LAYERS-1:0][  NORM_W-1:0] norm;

  always_ff @(posedge clk) begin
    if (reset) begin
      entry_valid <= 1'b0;
      square_valid <= 1'b0;
      norm_done <= 1'b0;
    end else begin
      entry_valid <= header_fire ? s_ch_tlast : row_fire;
      square_valid <= entry_valid;
      norm_done <= square_valid && square_last;
    end
  end

  // Rows are registered before the squares, to keep the stream input off the multiplier path.
  // A header that ends its matrix enters as a zero row, so the empty matrix still sorts.
  always_ff @(posedge clk) begin
    entry_first <= header_fire || (rx_row == '0);
    entry_last  <= matrix_end;
    entry_buf   <= write_buf;
    entry_row   <= header_fire ? '0 : row_masked;
  end

  logic signed [MAX_LAYERS-1:0][2*DATA_W-1:0] product_re;
  logic signed [MAX_LAYERS-1:0][2*DATA_W-1:0] product_im;

  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      logic signed [DATA_W-1:0] part_re;
      logic signed [DATA_W-1:0] part_im;
      part_re = entry_row[layer][DATA_W-1:0];
      part_im = entry_row[layer][WORD_W-1:DATA_W];
      product_re[layer] = part_re * part_re;
      product_im[layer] = part_im * part_im;
    end
  end

  always_ff @(posedge clk) begin
    square_first <= entry_first;
    square_last  <= entry_last;
    square_buf   <= entry_buf;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      square_re[layer] <= product_re[layer][SQUARE_W-1:0];
      square_im[layer] <= product_im[layer][SQUARE_W-1:0];
    end
  end

  logic [MAX_LAYERS-1:0][PAIR_W-1:0] pair_sum;

  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      pair_sum[layer] = PAIR_W'(square_re[layer]) + PAIR_W'(square_im[layer]);
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid) begin
      norm_buf <= square_buf;
      for (int layer = 0; layer < MAX_LAYERS; layer++) begin
        norm[layer] <= (square_first ? '0 : norm[layer]) + NORM_W'(pair_sum[layer]);
      end
    end
  end

  // LAYER SORT
  logic [7:0][KEY_W-1:0] sort_key;
  logic [7:0][KEY_W-1:0] sorted_key;
  logic                  sorted_valid;
  logic                  sorted_buf;

  // Unused layers sort last in index order, which leaves perm[k] = k above L. The index in the
  // low bits makes every key distinct, so ties keep the lower layer.
  always_comb begin
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      sort_key[layer] = {LAYER_W'(layer) >= buf_hdr[norm_buf].layers, norm[layer], INDEX_W'(layer)};
    end
  end

  tgl_sort8 #(
      .KEY_W(KEY_W),
      .TAG_W(1)
  ) u_sort (
      .clk      (clk),
      .rst_n    (!reset),
      .in_valid (norm_done),
      .in_tag   (norm_buf),
      .in_key   (sort_key),
      .out_valid(sorted_valid),
      .out_tag  (sorted_buf),
      .out_key  (sorted_key)
  );

  // NOISE TERMS
  logic                   launch_valid;
  logic [     DATA_W-1:0] launch_sigma2;
  logic                   sigma_valid;
  logic [ISQRT_OUT_W-1:0] sigma_value;
  logic                   inv_valid;
  logic [   INV_S2_W-1:0] inv_value;
  logic                   sigma_buf;
  logic                   inv_buf;

  always_ff @(posedge clk) begin
    if (reset) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= header_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (header_fire) begin
      launch_sigma2 <= s_ch_tdata[DATA_W-1:0];
    end
  end

  tgl_isqrt #(
      .IN_W (ISQRT_IN_W),
      .OUT_W(ISQRT_OUT_W)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (!reset),
      .in_valid (launch_valid),
      .in_value ({launch_sigma2, SIGMA2_FRAC'(0)}),
      .out_valid(sigma_valid),
      .out_value(sigma_value)
  );

  tgl_nr_recip #(
      .IN_W(DATA_W),
      .FI  (SIGMA2_FRAC),
      .FO  (INV_S2_FRAC),
      .WO  (INV_S2_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (!reset),
      .in_valid (launch_valid),
      .in_value (launch_sigma2),
      .out_valid(inv_valid),
      .out_value(inv_value)
  );

  // Results leave both units in header order, and headers alternate between the buffers.
  always_ff @(posedge clk) begin
    if (reset) begin
      sigma_buf <= 1'b0;
      inv_buf   <= 1'b0;
    end else begin
      if (sigma_valid) sigma_buf <= !sigma_buf;
      if (inv_valid) inv_buf <= !inv_buf;
    end
  end

  // BUFFER BOOKKEEPING
  logic start_out;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < BUFFERS; b++) begin
        buf_state[b] <= BUF_FREE;
        buf_rows[b]  <= '0;
      end
      buf_sorted <= '0;
      buf_sigma <= '0;
      buf_inv <= '0;
    end else begin
      if (start_out) begin
        buf_state[read_buf] <= BUF_FREE;
      end
      if (header_fire) begin
        buf_state[write_buf] <= s_ch_tlast ? BUF_FULL : BUF_FILL;
        buf_rows[write_buf] <= '0;
        buf_sorted[write_buf] <= 1'b0;
        buf_sigma[write_buf] <= 1'b0;
        buf_inv[write_buf] <= 1'b0;
      end
      if (row_fire) begin
        buf_rows[write_buf] <= NROWS_W'(rx_row) + 1'b1;
        if (matrix_end) begin
          buf_state[write_buf] <= BUF_FULL;
        end
      end
      if (sorted_valid) buf_sorted[sorted_buf] <= 1'b1;
      if (sigma_valid) buf_sigma[sigma_buf] <= 1'b1;
      if (inv_valid) buf_inv[inv_buf] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (header_fire) begin
      buf_hdr[write_buf].slot <= walk_slot;
      buf_hdr[write_buf].bank <= walk_bank;
      buf_hdr[write_buf].prb <= walk_prb;
      buf_hdr[write_buf].layers <= walk_layers;
      buf_hdr[write_buf].ports <= walk_ports;
      buf_hdr[write_buf].modulation <= walk_modulation;
      buf_hdr[write_buf].swap_cap <= walk_swap_cap;
      buf_hdr[write_buf].sigma2 <= s_ch_tdata[DATA_W-1:0];
      buf_hdr[write_buf].error <= s_ch_tlast;
      buf_seq[write_buf] <= walk_seq;
    end
    if (row_fire && (s_ch_tlast != last_row)) begin
      buf_hdr[write_buf].error <= 1'b1;
    end
    if (sorted_valid) begin
      for (int k = 0; k < MAX_LAYERS; k++) begin
        buf_hdr[sorted_buf].perm[3*k+:3] <= sorted_key[k][INDEX_W-1:0];
      end
    end
    if (sigma_valid) buf_hdr[sigma_buf].sigma <= DATA_W'(sigma_value);
    if (inv_valid) buf_hdr[inv_buf].inv_s2 <= inv_value;
  end

  // SORTED OUTPUT
  mat_hdr_t               out_hdr;
  logic     [NROWS_W-1:0] out_rows;
  logic                   out_load;
  row_t                   out_source;

  assign start_out = !out_busy && (buf_state[read_buf] == BUF_FULL) && buf_sorted[read_buf]
      && buf_sigma[read_buf] && buf_inv[read_buf];
  assign out_load = out_busy && (!mat.valid || mat.ready);

  assign rows.read_buf = out_buf;
  assign rows.read_row = out_row[ROW_W-1:0];
  assign rows.read_perm = out_hdr.perm;
  assign out_source = (out_row >= out_rows) ? '0 : rows.read_data;

  always_ff @(posedge clk) begin
    if (reset) begin
      out_busy  <= 1'b0;
      out_buf   <= 1'b0;
      out_row   <= '0;
      read_buf  <= 1'b0;
      mat.valid <= 1'b0;
    end else begin
      if (start_out) begin
        out_busy <= 1'b1;
        out_buf  <= read_buf;
        out_row  <= '0;
        read_buf <= !read_buf;
      end else if (out_load) begin
        out_row <= out_row + 1'b1;
        if (out_row == NROWS_W'(ROWS - 1)) begin
          out_busy <= 1'b0;
        end
      end
      if (out_load) begin
        mat.valid <= 1'b1;
      end else if (mat.ready) begin
        mat.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_out) begin
      out_hdr  <= buf_hdr[read_buf];
      out_rows <= buf_rows[read_buf];
    end
    if (out_load) begin
      mat.row <= out_source;
      mat.row_index <= out_row[ROW_W-1:0];
      mat.last <= (out_row == NROWS_W'(ROWS - 1));
      mat.hdr <= out_hdr;
    end
  end

  // WAIT STATUS
  always_comb begin
    waiting = WAIT_NONE;
    job_seq = walk_seq;
    case (rx_state)
      RX_HEADER: begin
        if (walk_active && (buf_state[write_buf] == BUF_FREE)) begin
          if (!ctx.is_free) begin
            waiting = WAIT_CTX;
          end else if (!s_ch_tvalid) begin
            waiting = WAIT_S_CH;
          end
        end
      end
      RX_ROWS: begin
        job_seq = buf_seq[write_buf];
        if (row_room && !s_ch_tvalid) begin
          waiting = WAIT_S_CH;
        end
      end
      default: begin
        job_seq = buf_seq[!write_buf];
        if (!s_ch_tvalid) begin
          waiting = WAIT_S_CH;
        end
      end
    endcase
  end

endmodule
