// A priori LLRs of one rescored RE, requested by the iterative pass from the a priori port.
interface tgl_apr_if;
  import tgl_pkg::*;

  localparam int RE_BYTES = MAX_LAYERS * 8;
  localparam int BYTES_W = $clog2(RE_BYTES + 1);

  logic                           req_valid;
  logic                           req_ready;
  logic [ BYTES_W-1:0]            req_bytes;  // L * Qm of the window entry
  logic                           req_last;  // last RE of the rescore job

  logic                           rsp_valid;
  logic                           rsp_ready;
  logic [RE_BYTES-1:0][APR_W-1:0] rsp_llr;  // NR order, zero at and above req_bytes
  logic                           rsp_missing;  // cut off by an early TLAST
  logic                           rsp_error;  // late TLAST, flagged on the job's last beat

  modport iter(
      output req_valid,
      output req_bytes,
      output req_last,
      input req_ready,
      input rsp_valid,
      input rsp_llr,
      input rsp_missing,
      input rsp_error,
      output rsp_ready
  );
  modport ingress(
      input req_valid,
      input req_bytes,
      input req_last,
      output req_ready,
      output rsp_valid,
      output rsp_llr,
      output rsp_missing,
      output rsp_error,
      input rsp_ready
  );
endinterface
