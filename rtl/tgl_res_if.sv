// Detection results of one RE into egress, LLRs in detection order.
interface tgl_res_if;
  import tgl_pkg::*;

  logic                                    valid;
  re_sb_t                                  sb;
  logic   [    PERM_W-1:0]                 perm;
  logic   [MAX_LAYERS-1:0][7:0][LLR_W-1:0] llr;  // [sorted layer][bit]

  modport source(output valid, output sb, output perm, output llr);
  modport sink(input valid, input sb, input perm, input llr);
endinterface
