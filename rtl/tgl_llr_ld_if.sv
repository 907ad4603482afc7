// Consumer cache load of the LLR unit.
interface tgl_llr_ld_if;
  import tgl_pkg::*;

  logic      valid;
  logic      entry;
  llr_ctx_t  data;

  modport ctx (output valid, output entry, output data);
  modport consumer (input valid, input entry, input data);
endinterface
