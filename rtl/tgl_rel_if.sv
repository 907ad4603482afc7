// Release of a finished job's contexts.
interface tgl_rel_if;
  import tgl_pkg::*;

  logic              valid;
  logic              bank;
  logic [SLOT_W-1:0] slot;

  modport source(output valid, output bank, output slot);
  modport sink(input valid, input bank, input slot);
endinterface
