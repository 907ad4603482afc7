// Context claim by channel ingress.
interface tgl_ctx_ch_if;
  import tgl_pkg::*;

  logic              bank;
  logic [ PRB_W-1:0] prb;
  logic              is_free;  // state of (bank, prb) is FREE
  logic              claim;  // mark BUSY with owner, only when is_free
  logic [SLOT_W-1:0] owner;

  modport ingress(output bank, output prb, output claim, output owner, input is_free);
  modport ctx(input bank, input prb, input claim, input owner, output is_free);
  modport monitor(input bank, input prb, input claim, input owner, input is_free);
endinterface
