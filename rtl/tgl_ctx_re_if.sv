// Context state query and run load trigger from RE ingress.
interface tgl_ctx_re_if;
  import tgl_pkg::*;

  logic                    bank;
  logic       [ PRB_W-1:0] prb;
  ctx_state_e              state;
  logic       [SLOT_W-1:0] owner;
  logic                    trigger;  // load (bank, prb) into the consumer entry
  logic                    entry;

  modport ingress(output bank, output prb, output trigger, output entry, input state, input owner);
  modport ctx(input bank, input prb, input trigger, input entry, output state, output owner);
  modport monitor(input bank, input prb, input trigger, input entry, input state, input owner);
endinterface
