// Two matrix buffers of channel ingress, held in flops and read out with the layer permutation.
module tgl_ingress_ch_rows
  import tgl_pkg::*;
(
    input logic                clk,
          tgl_ch_rows_if.store rows
);

  localparam int ROWS = MAX_PORTS;
  localparam int BUFFERS = 2;
  localparam int WORD_W = 2 * DATA_W;

  typedef logic [MAX_LAYERS-1:0][WORD_W-1:0] row_t;

  // ROW STORAGE
  // Each buffer is a flop array of its own, within the size allowed for flops.
  row_t buffer_read[BUFFERS];

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    row_t stored[ROWS];

    always_ff @(posedge clk) begin
      if (rows.write && (rows.write_buf == 1'(b))) begin
        stored[rows.write_row] <= rows.write_data;
      end
    end

    assign buffer_read[b] = stored[rows.read_row];
  end

  // LAYER PERMUTATION
  always_comb begin
    for (int k = 0; k < MAX_LAYERS; k++) begin
      rows.read_data[k] = buffer_read[rows.read_buf][rows.read_perm[3*k+:3]];
    end
  end

endmodule
