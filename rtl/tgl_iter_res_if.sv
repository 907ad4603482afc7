// Rescored REs from the iterative pass into egress, LLRs in detection order.
interface tgl_iter_res_if;
  import tgl_pkg::*;

  logic valid;
  logic ready;
  re_sb_t sb;
  logic [PERM_W-1:0] perm;
  logic [MAX_LAYERS-1:0][7:0][LLR_W-1:0] llr;  // [sorted layer][bit]
  logic job_error;  // framing error flagged on the RE's last beat

  modport source(output valid, output sb, output perm, output llr, output job_error, input ready);
  modport sink(input valid, input sb, input perm, input llr, input job_error, output ready);
endinterface
