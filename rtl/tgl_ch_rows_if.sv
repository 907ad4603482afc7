// Row buffers of channel ingress, written by the receive side and read in sorted layer order.
interface tgl_ch_rows_if;
  import tgl_pkg::*;

  localparam int ROW_W = $clog2(MAX_PORTS);

  logic write;
  logic write_buf;
  logic [ROW_W-1:0] write_row;
  logic [MAX_LAYERS-1:0][2*DATA_W-1:0] write_data;  // ports and layers past the header already zero
  logic read_buf;
  logic [ROW_W-1:0] read_row;
  logic [PERM_W-1:0] read_perm;  // read_perm[3k+:3] is the layer read at position k
  logic [MAX_LAYERS-1:0][2*DATA_W-1:0] read_data;  // row read_row of read_buf, permuted

  modport ingress(
      output write,
      output write_buf,
      output write_row,
      output write_data,
      output read_buf,
      output read_row,
      output read_perm,
      input read_data
  );
  modport store(
      input write,
      input write_buf,
      input write_row,
      input write_data,
      input read_buf,
      input read_row,
      input read_perm,
      output read_data
  );
endinterface
