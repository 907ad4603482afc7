// Admitted RE into the rotation unit.
interface tgl_re_if;
  import tgl_pkg::*;

  logic                                 valid;
  re_sb_t                               sb;
  logic   [MAX_PORTS-1:0][2*DATA_W-1:0] y;  // Q in [31:16], I in [15:0]

  modport source(output valid, output sb, output y);
  modport sink(input valid, input sb, input y);
endinterface
