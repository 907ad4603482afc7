// Consumer cache load of the LLR unit.
interface tgl_llr_ld_if;
  import tgl_pkg::*;

  logic valid;
  logic entry;
  logic [LLR_LD_BEAT_W-1:0] beat;  // 0: llr_base_t in the low bits, 1 to 8: rows of T (reduction builds)
  logic [PREP_W-1:0] data;

  modport ctx(output valid, output entry, output beat, output data);
  modport consumer(input valid, input entry, input beat, input data);
endinterface
