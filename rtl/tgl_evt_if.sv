// Event and status signals from the units to the register file.
interface tgl_evt_if;
  import tgl_pkg::*;

  logic re_in;  // an RE admitted
  logic matrix_in;  // a matrix claimed its context
  logic re_early_last;
  logic re_late_last;
  logic ch_early_last;
  logic ch_late_last;
  logic apr_early_last;
  logic apr_late_last;
  logic [JOB_SEQ_W-1:0] ch_seq;  // job the channel side reports on, counted in push order
  wait_e ch_waiting;
  logic [JOB_SEQ_W-1:0] re_seq;  // oldest job the RE side holds
  wait_e re_waiting;
  logic apr_waiting;  // the oldest open rescore job waits for a priori beats
  logic [JOB_SEQ_W-1:0] apr_done;  // rescore jobs whose a priori input is complete
  logic ctx_ready;  // a context became READY
  logic lll_cap;
  logic lll_overflow;
  logic lll_degenerate;
  logic re_out;  // an RE left egress
  logic job_done;  // a job's last beat left egress
  logic llr_held;  // a beat on m_llr is not taken

  modport ingress(
      output re_in,
      output matrix_in,
      output re_early_last,
      output re_late_last,
      output ch_early_last,
      output ch_late_last,
      output apr_early_last,
      output apr_late_last,
      output ch_seq,
      output ch_waiting,
      output re_seq,
      output re_waiting,
      output apr_waiting,
      output apr_done
  );
  modport ctx(output ctx_ready, output lll_cap, output lll_overflow, output lll_degenerate);
  modport egress(output re_out, output job_done, output llr_held);
  modport regs(
      input re_in,
      input matrix_in,
      input re_early_last,
      input re_late_last,
      input ch_early_last,
      input ch_late_last,
      input apr_early_last,
      input apr_late_last,
      input ch_seq,
      input ch_waiting,
      input re_seq,
      input re_waiting,
      input apr_waiting,
      input apr_done,
      input ctx_ready,
      input lll_cap,
      input lll_overflow,
      input lll_degenerate,
      input re_out,
      input job_done,
      input llr_held
  );
endinterface
