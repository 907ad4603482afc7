// Candidate list of one RE of a store job, from the LLR unit into the candidate window.
interface tgl_store_if;
  import tgl_pkg::*;

  logic                                  valid;  // one beat per RE of a store job
  re_sb_t                                sb;  // win_addr, erasure, layers, modulation, k, slot
  logic   [     PERM_W-1:0]              perm;
  logic   [LLR_SCALE_W-1:0]              scale;  // SC of the RE
  logic   [      MAX_K-1:0]              cand_valid;
  logic   [      MAX_K-1:0][LABEL_W-1:0] bits;  // [candidate][8 * sorted layer + bit]
  logic   [      MAX_K-1:0][DELTA_W-1:0] delta;  // usat(m' - m'_best, 24)

  modport source(
      output valid,
      output sb,
      output perm,
      output scale,
      output cand_valid,
      output bits,
      output delta
  );
  modport sink(
      input valid,
      input sb,
      input perm,
      input scale,
      input cand_valid,
      input bits,
      input delta
  );
endinterface
