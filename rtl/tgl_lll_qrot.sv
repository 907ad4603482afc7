// Givens rotation of the Q rows of one reduction engine, replaying the logged swaps chunk by chunk.
module tgl_lll_qrot
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic                     clk,
    input  logic                     reset,
    input  logic                     clear,          // a new context starts loading
    input  logic                     loaded,         // every Q row and d are in
    input  logic                     log_valid,
    output logic                     log_ready,
    input  logic  [       DIM_W-1:0] log_k,
    input  word_t                    log_cg,
    input  word_t                    log_sg,
    output logic                     busy,
    output logic  [       DIM_W-1:0] operand_k,      // rows k-1 and k are read
    output logic  [   Q_CHUNK_W-1:0] operand_chunk,
    input  word_t [Q_CHUNK_COLS-1:0] operand_upper,  // row k-1 of the chunk
    input  word_t [Q_CHUNK_COLS-1:0] operand_lower,  // row k of the chunk
    output logic                     apply_valid,
    output logic  [       DIM_W-1:0] apply_k,
    output logic  [   Q_CHUNK_W-1:0] apply_chunk,
    output word_t [Q_CHUNK_COLS-1:0] apply_upper,    // new words of row k-1
    output word_t [Q_CHUNK_COLS-1:0] apply_lower     // new words of row k
);

  localparam int LOG_DEPTH = 4;
  localparam int LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int CHUNK_COLS = Q_CHUNK_COLS;
  localparam int CHUNKS = Q_CHUNKS;
  localparam int CHUNK_W = Q_CHUNK_W;
  localparam int PROD_W = 2 * DATA_W;

  typedef struct packed {
    logic [DIM_W-1:0] k;
    word_t            cg;
    word_t            sg;
  } entry_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] cg_x;
    logic signed [PROD_W-1:0] sg_y;
    logic signed [PROD_W-1:0] sg_x;
    logic signed [PROD_W-1:0] cg_y;
  } products_t;

  // SWAP LOG
  entry_t log_mem[LOG_DEPTH];
  logic [LOG_PTR_W-1:0] write_ptr;
  logic [LOG_PTR_W-1:0] read_ptr;
  logic [LOG_PTR_W:0] count;
  logic pop;

  assign log_ready = count != (LOG_PTR_W + 1)'(LOG_DEPTH);

  always_ff @(posedge clk) begin
    if (reset || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (log_valid && log_ready) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      count <= count + (LOG_PTR_W + 1)'(log_valid && log_ready) - (LOG_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (log_valid && log_ready) begin
      log_mem[write_ptr].k  <= log_k;
      log_mem[write_ptr].cg <= log_cg;
      log_mem[write_ptr].sg <= log_sg;
    end
  end

  // CHUNK SEQUENCER
  logic active;
  logic [CHUNK_W-1:0] chunk;
  entry_t current;

  assign pop = loaded && count != '0 && (!active || chunk == CHUNK_W'(CHUNKS - 1));

  always_ff @(posedge clk) begin
    if (reset || clear) begin
      active <= 1'b0;
      chunk  <= '0;
    end else begin
      if (pop) active <= 1'b1;
      else if (chunk == CHUNK_W'(CHUNKS - 1)) active <= 1'b0;
      if (active) chunk <= chunk + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) current <= log_mem[read_ptr];
  end

  // OPERANDS
  assign operand_k = current.k;
  assign operand_chunk = chunk;

  logic                read_valid;
  logic  [  DIM_W-1:0] read_k;
  logic  [CHUNK_W-1:0] read_chunk;
  word_t               read_cg;
  word_t               read_sg;
  word_t               read_x     [CHUNK_COLS];
  word_t               read_y     [CHUNK_COLS];

  always_ff @(posedge clk) begin
    if (reset || clear) read_valid <= 1'b0;
    else read_valid <= active;
  end

  always_ff @(posedge clk) begin
    read_k <= current.k;
    read_chunk <= chunk;
    read_cg <= current.cg;
    read_sg <= current.sg;
    for (int col = 0; col < CHUNK_COLS; col++) begin
      read_x[col] <= operand_upper[col];
      read_y[col] <= operand_lower[col];
    end
  end

  // PRODUCTS
  products_t apply_q[CHUNK_COLS];

  always_ff @(posedge clk) begin
    if (reset || clear) apply_valid <= 1'b0;
    else apply_valid <= read_valid;
  end

  always_ff @(posedge clk) begin
    apply_k <= read_k;
    apply_chunk <= read_chunk;
    for (int col = 0; col < CHUNK_COLS; col++) begin
      apply_q[col].cg_x <= read_cg * read_x[col];
      apply_q[col].sg_y <= read_sg * read_y[col];
      apply_q[col].sg_x <= read_sg * read_x[col];
      apply_q[col].cg_y <= read_cg * read_y[col];
    end
  end

  // ROTATED WORDS
  always_comb begin
    for (int col = 0; col < CHUNK_COLS; col++) begin
      apply_upper[col] = givens_round(WIDE_W'(apply_q[col].cg_x) + WIDE_W'(apply_q[col].sg_y));
      apply_lower[col] = givens_round(WIDE_W'(apply_q[col].sg_x) - WIDE_W'(apply_q[col].cg_y));
    end
  end

  assign busy = count != '0 || active || read_valid || apply_valid;

endmodule
