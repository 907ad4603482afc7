// Q rows of one reduction engine, loaded from QR and rewritten chunk by chunk by the rotation.
module tgl_lll_qstore
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input  logic                     clk,
    input  logic                     q_we,
    input  logic  [       DIM_W-1:0] q_row,
    input  qrow_t                    q_data,
    input  logic                     apply_valid,
    input  logic  [       DIM_W-1:0] apply_k,
    input  logic  [   Q_CHUNK_W-1:0] apply_chunk,
    input  word_t [Q_CHUNK_COLS-1:0] apply_upper,    // new words of row k-1
    input  word_t [Q_CHUNK_COLS-1:0] apply_lower,    // new words of row k
    input  logic  [       DIM_W-1:0] operand_k,
    input  logic  [   Q_CHUNK_W-1:0] operand_chunk,
    output word_t [Q_CHUNK_COLS-1:0] operand_upper,  // row k-1 of the chunk
    output word_t [Q_CHUNK_COLS-1:0] operand_lower,  // row k of the chunk
    input  logic  [       DIM_W-1:0] unload_row,
    output qrow_t                    unload_data
);

  qrow_t q[DIM];

  // STORE
  for (genvar row = 0; row < DIM; row++) begin : g_row
    always_ff @(posedge clk) begin
      if (q_we && q_row == DIM_W'(row)) begin
        q[row] <= q_data;
      end else if (apply_valid && apply_k - 1'b1 == DIM_W'(row)) begin
        for (int col = 0; col < Q_CHUNK_COLS; col++) begin
          q[row][Q_CHUNK_COLS*apply_chunk+col] <= apply_upper[col];
        end
      end else if (apply_valid && apply_k == DIM_W'(row)) begin
        for (int col = 0; col < Q_CHUNK_COLS; col++) begin
          q[row][Q_CHUNK_COLS*apply_chunk+col] <= apply_lower[col];
        end
      end
    end
  end

  // READ PORTS
  always_comb begin
    for (int col = 0; col < Q_CHUNK_COLS; col++) begin
      operand_upper[col] = q[operand_k-1'b1][Q_CHUNK_COLS*operand_chunk+col];
      operand_lower[col] = q[operand_k][Q_CHUNK_COLS*operand_chunk+col];
    end
  end

  assign unload_data = q[unload_row];

endmodule
