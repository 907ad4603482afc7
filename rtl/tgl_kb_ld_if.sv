// Consumer cache loads of the tree stages, one port per level, shared by both lanes.
interface tgl_kb_ld_if;
  import tgl_pkg::*;

  logic      [MAX_LEVELS-1:0] valid;
  logic      [MAX_LEVELS-1:0] entry;
  kb_level_t                  data  [MAX_LEVELS];

  modport ctx(output valid, output entry, output data);
  modport consumer(input valid, input entry, input data);
endinterface
