package tb_pkg;

  // REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_ERROR = 12'h010;
  localparam logic [11:0] REG_EVENT = 12'h014;
  localparam logic [11:0] REG_IRQ_ERR_EN = 12'h018;
  localparam logic [11:0] REG_IRQ_EVT_EN = 12'h01C;
  localparam logic [11:0] REG_JOB_PRB = 12'h020;
  localparam logic [11:0] REG_JOB_CFG = 12'h024;
  localparam logic [11:0] REG_JOB_LLL = 12'h028;
  localparam logic [11:0] REG_JOB_WIN = 12'h02C;
  localparam logic [11:0] REG_JOB_TAG = 12'h030;
  localparam logic [11:0] REG_JOB_PUSH = 12'h034;
  localparam logic [11:0] REG_JOB_LAST = 12'h038;
  localparam logic [11:0] REG_CNT_RE_IN = 12'h040;
  localparam logic [11:0] REG_CNT_RE_OUT = 12'h044;
  localparam logic [11:0] REG_CNT_MATRIX = 12'h048;
  localparam logic [11:0] REG_CNT_JOB_DONE = 12'h04C;
  localparam logic [11:0] REG_CNT_LLL_CAP = 12'h050;
  localparam logic [11:0] REG_CTX_ADDR = 12'h060;
  localparam logic [11:0] REG_CTX_DATA = 12'h064;
  localparam logic [11:0] REG_CTX_STATE = 12'h068;

  localparam logic [31:0] ID_VALUE = 32'h5447_4C4D;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // CTRL, STATUS AND ERROR FIELDS
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h1;
  localparam logic [31:0] CTRL_RESTART = 32'h2;

  // JOB_TAG written through an early hard reset, which the model takes as the register's value after it
  localparam logic [31:0] EARLY_RESET_TAG = 32'h0000_00A5;

  localparam int PHASE_RUNNING = 0;
  localparam int PHASE_DRAINING = 1;
  localparam int PHASE_SOFT_RESET = 2;
  localparam int PHASE_FLUSHING = 3;

  localparam int ERR_DESC_INVALID = 0;
  localparam int ERR_TABLE_FULL = 1;
  localparam int ERR_PUSH_BLOCKED = 2;
  localparam int ERR_RE_EARLY_LAST = 3;
  localparam int ERR_RE_LATE_LAST = 4;
  localparam int ERR_CH_EARLY_LAST = 5;
  localparam int ERR_CH_LATE_LAST = 6;
  localparam int ERR_BITS = 12;
  localparam logic [31:0] ERR_PUSH_MASK = 32'h7;

  localparam int CTX_FREE = 0;
  localparam int CTX_BUSY = 1;
  localparam int CTX_READY = 2;

  // TARGETS
  localparam real CLOCK_MHZ = 368.64;
  localparam real TARGET_MRES = 91.7;
  localparam int TARGET_LATENCY = 224;
  localparam int TARGET_CTX_PREP = 1024;
  localparam int TARGET_MATRIX_INTERVAL = 336;

  // Cycles by which the wait code of STATUS trails the ports it reports on, as the interface note gives it. A read
  // returns the code of the cycle that ends this many edges before the edge of its AR handshake.
  localparam int STATUS_WAIT_DELAY = 1;
  localparam int RE_INTERVAL = 4;  // cycles per RE of the RE path
  localparam int TARGET_RESCORE_CYCLES = 2;  // per RE, 8 layers 64-QAM K = 8

  // BEATS AND JOBS
  localparam int MATRIX_BEATS = 17;  // s_ch beats of one matrix

  // REDUCED CONTEXTS
  localparam longint TRANSFORM_MAX = 32767;  // T and Tinv entries, S15.0

  // The reduction monitor's verdict on the basis last prepared in each context, by {bank, PRB}. tb_top copies
  // it from the monitor, and the readback check, which never sees the QR's R, looks it up.
  bit singular_verdict[int];

  typedef struct {
    int           phase;
    int           gap;  // idle cycles before the beat
    bit           re_end;  // last beat of its RE
    bit           last;
    logic [255:0] data;
  } stream_beat_t;

  typedef struct {
    int           phase;
    bit           certain;  // must appear, as opposed to cut short by a reset
    int           job;  // position in the phase
    int           re;
    int           beat;
    bit           re_end;
    bit           last;
    logic [8:0]   user;
    logic [31:0]  keep;
    logic [255:0] data;
  } llr_beat_t;

  typedef struct {
    logic [31:0] prb;
    logic [31:0] cfg;
    logic [31:0] tag;
  } job_entry_t;

  // ERROR COUNT
  int unsigned error_count;
  int unsigned error_limit = 30;

  function automatic void fail(string message);
    error_count++;
    if (error_count <= error_limit) $error("%s", message);
  endfunction

  function automatic void note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  function automatic logic [255:0] keep_mask(logic [31:0] keep);
    logic [255:0] mask;
    for (int b = 0; b < 32; b++) mask[8*b+:8] = {8{keep[b]}};
    return mask;
  endfunction

  function automatic int job_res(logic [31:0] prb, logic [31:0] cfg);
    return int'(prb[24:16]) * 12 * int'(cfg[31:28]);
  endfunction

  function automatic int job_bytes(logic [31:0] cfg);
    return int'(cfg[3:0]) * 2 * (int'(cfg[13:12]) + 1);
  endfunction

  // JOB COVERAGE
  covergroup job_cg with function sample (int layers, int modulation, int k, int ports);
    layers_cp : coverpoint layers {bins value[] = {[1 : 8]};}
    modulation_cp : coverpoint modulation {bins value[] = {[0 : 3]};}
    k_cp : coverpoint k {bins value[] = {[1 : 8]};}
    ports_cp : coverpoint ports {bins few = {[1 : 4]}; bins some = {[5 : 8]}; bins many = {[9 : 16]};}
    layers_modulation_cx : cross layers_cp, modulation_cp;
  endgroup

  `include "tb_case.svh"
  `include "tb_host.svh"
  `include "tb_stream.svh"
  `include "tb_scoreboard.svh"
  `include "tb_ldpc.svh"
  `include "tb_readback.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"

endpackage
