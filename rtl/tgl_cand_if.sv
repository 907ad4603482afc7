// Candidate lists in RE order, two candidates a beat, four beats a list.
interface tgl_cand_if;
  import tgl_pkg::*;

  logic                       valid;
  logic                       first;
  logic                       last;
  re_sb_t                     sb;
  cand_t  [CAND_PER_BEAT-1:0] cand;

  modport source(output valid, output first, output last, output sb, output cand);
  modport sink(input valid, input first, input last, input sb, input cand);
endinterface
