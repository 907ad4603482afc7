// Sorted channel matrix from channel ingress to context preparation.
interface tgl_mat_if;
  import tgl_pkg::*;

  logic                                    valid;
  logic                                    ready;
  logic                                    last;  // row 15
  logic     [           3:0]               row_index;
  mat_hdr_t                                hdr;  // stable over all rows of a matrix
  logic     [MAX_LAYERS-1:0][2*DATA_W-1:0] row;  // sorted layers, Q in [31:16], I in [15:0]

  modport source(output valid, output last, output row_index, output hdr, output row, input ready);
  modport sink(input valid, input last, input row_index, input hdr, input row, output ready);
  modport monitor(input valid, input last, input row_index, input hdr, input row, input ready);
endinterface
