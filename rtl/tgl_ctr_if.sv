// Scaled, shifted observation and initial SIC centers into the tree search.
interface tgl_ctr_if;
  import tgl_pkg::*;

  logic                                valid;
  re_sb_t                              sb;
  logic   [MAX_LEVELS-1:0][DATA_W-1:0] center;  // S7.8 per real level

  modport source(output valid, output sb, output center);
  modport sink(input valid, input sb, input center);
endinterface
