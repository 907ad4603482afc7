// AXI4-Lite register file, job push and validation, status, soft reset sequencing.
module tgl_regs
  import tgl_pkg::*;
#(
    parameter bit LR_EN = 1'b1,
    parameter bit ITER_EN = 1'b1,
    parameter int NUM_PRB_P = NUM_PRB,
    parameter int JOB_DEPTH_P = JOB_DEPTH,
    parameter int WINDOW_RES_P = WINDOW_RES,
    parameter int JOB_CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic                 irq,

    tgl_job_if.server job[JOB_CLIENTS],
    tgl_ctl_if.regs   ctl,
    tgl_evt_if.regs   evt,
    tgl_rb_if.regs    rb
);

  // REGISTER OFFSETS
  localparam logic [AXIL_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_AW-1:0] ADDR_BUILD = 12'h004;
  localparam logic [AXIL_AW-1:0] ADDR_CTRL = 12'h008;
  localparam logic [AXIL_AW-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [AXIL_AW-1:0] ADDR_ERROR = 12'h010;
  localparam logic [AXIL_AW-1:0] ADDR_EVENT = 12'h014;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_ERR_EN = 12'h018;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_EVT_EN = 12'h01C;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_PRB = 12'h020;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_CFG = 12'h024;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_LLL = 12'h028;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_WIN = 12'h02C;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_TAG = 12'h030;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_PUSH = 12'h034;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_LAST = 12'h038;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_RE_IN = 12'h040;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_RE_OUT = 12'h044;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_MATRIX = 12'h048;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_JOB_DONE = 12'h04C;
  localparam logic [AXIL_AW-1:0] ADDR_CNT_LLL_CAP = 12'h050;
  localparam logic [AXIL_AW-1:0] ADDR_CTX_ADDR = 12'h060;
  localparam logic [AXIL_AW-1:0] ADDR_CTX_DATA = 12'h064;
  localparam logic [AXIL_AW-1:0] ADDR_CTX_STATE = 12'h068;

  localparam logic [31:0] ID_VALUE = 32'h5447_4C4D;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int ERROR_BITS = 12;
  localparam int EVENT_BITS = 1;

  // ERROR BIT POSITIONS
  localparam int ERR_DESC_INVALID = 0;
  localparam int ERR_TABLE_FULL = 1;
  localparam int ERR_PUSH_BLOCKED = 2;
  localparam int ERR_RE_EARLY_LAST = 3;
  localparam int ERR_RE_LATE_LAST = 4;
  localparam int ERR_CH_EARLY_LAST = 5;
  localparam int ERR_CH_LATE_LAST = 6;
  localparam int ERR_APR_EARLY_LAST = 7;
  localparam int ERR_APR_LATE_LAST = 8;
  localparam int ERR_LLL_CAP = 9;
  localparam int ERR_LLL_OVERFLOW = 10;
  localparam int ERR_LLL_DEGENERATE = 11;

  // SOFT RESET PHASES
  typedef enum logic [1:0] {
    PHASE_RUN   = 2'd0,
    PHASE_DRAIN = 2'd1,
    PHASE_RESET = 2'd2,
    PHASE_FLUSH = 2'd3
  } phase_e;

  phase_e phase;
  logic [$clog2(SOFT_RESET_CYCLES+1)-1:0] reset_count;

  // CONFIGURATION REGISTERS
  localparam logic [31:0] MASK_JOB_PRB = 32'h01FF_01FF;
  localparam logic [31:0] MASK_JOB_CFG = 32'hF13F_31FF;
  localparam logic [31:0] MASK_JOB_LLL = 32'h0000_00FF;
  localparam logic [31:0] MASK_JOB_WIN = 32'h0000_07FF;
  localparam logic [31:0] MASK_JOB_TAG = 32'h0000_00FF;
  localparam logic [31:0] MASK_IRQ_ERR_EN = 32'h0000_0FFF;
  localparam logic [31:0] MASK_IRQ_EVT_EN = 32'h0000_0001;
  localparam logic [31:0] MASK_CTX_ADDR = 32'h0FFF_F3FF;

  logic [          31:0] reg_job_prb;
  logic [          31:0] reg_job_cfg;
  logic [          31:0] reg_job_lll;
  logic [          31:0] reg_job_win;
  logic [          31:0] reg_job_tag;
  logic [          31:0] reg_irq_err_en;
  logic [          31:0] reg_irq_evt_en;
  logic [          31:0] ctx_addr;

  logic [     PRB_W-1:0] job_first_prb;
  logic [     PRB_W-1:0] job_prb_count;
  logic [   LAYER_W-1:0] job_layers;
  logic [    PORT_W-1:0] job_ports;
  logic [           1:0] job_modulation;
  logic [       K_W-1:0] job_k;
  logic [           1:0] job_pass;
  logic                  job_bank;
  logic [     SYM_W-1:0] job_symbols;
  logic [     CAP_W-1:0] job_swap_cap;
  logic [     WIN_W-1:0] job_win_base;
  logic [     TAG_W-1:0] job_tag;
  logic [ERROR_BITS-1:0] irq_err_en;
  logic [EVENT_BITS-1:0] irq_evt_en;

  assign job_first_prb = reg_job_prb[8:0];
  assign job_prb_count = reg_job_prb[24:16];
  assign job_layers = reg_job_cfg[3:0];
  assign job_ports = reg_job_cfg[8:4];
  assign job_modulation = reg_job_cfg[13:12];
  assign job_k = reg_job_cfg[19:16];
  assign job_pass = reg_job_cfg[21:20];
  assign job_bank = reg_job_cfg[24];
  assign job_symbols = reg_job_cfg[31:28];
  assign job_swap_cap = reg_job_lll[7:0];
  assign job_win_base = reg_job_win[10:0];
  assign job_tag = reg_job_tag[7:0];
  assign irq_err_en = reg_irq_err_en[ERROR_BITS-1:0];
  assign irq_evt_en = reg_irq_evt_en[EVENT_BITS-1:0];

  // STATUS REGISTERS
  logic [ERROR_BITS-1:0] error_bits;
  logic [EVENT_BITS-1:0] event_bits;
  logic [          31:0] count_re_in;
  logic [          31:0] count_re_out;
  logic [          31:0] count_matrix;
  logic [          31:0] count_job_done;
  logic [          31:0] count_lll_cap;
  logic [    SLOT_W-1:0] last_slot;
  logic                  last_slot_valid;

  // WRITE CHANNEL
  logic                  aw_held;
  logic                  bvalid_q;
  logic [   AXIL_AW-1:0] aw_addr;
  logic                  w_held;
  logic [   AXIL_DW-1:0] w_data;
  logic [ AXIL_DW/8-1:0] w_strb;
  logic                  write_fire;
  logic [   AXIL_AW-1:0] write_addr;
  logic [          31:0] write_mask;
  logic                  write_known;

  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready = rst_n && !w_held;
  assign write_addr = {aw_addr[AXIL_AW-1:2], 2'b00};
  assign write_fire = aw_held && w_held && !bvalid_q;
  assign s_axil_bvalid = rst_n && bvalid_q;

  always_comb begin
    for (int b = 0; b < AXIL_DW / 8; b++) write_mask[8*b+:8] = {8{w_strb[b]}};
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  always_comb begin
    case (write_addr)
      ADDR_CTRL, ADDR_ERROR, ADDR_EVENT, ADDR_IRQ_ERR_EN, ADDR_IRQ_EVT_EN, ADDR_JOB_PRB, ADDR_JOB_CFG,
      ADDR_JOB_LLL, ADDR_JOB_WIN, ADDR_JOB_TAG, ADDR_JOB_PUSH, ADDR_CTX_ADDR:
      write_known = 1'b1;
      ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_JOB_LAST, ADDR_CNT_RE_IN, ADDR_CNT_RE_OUT, ADDR_CNT_MATRIX,
      ADDR_CNT_JOB_DONE, ADDR_CNT_LLL_CAP, ADDR_CTX_DATA, ADDR_CTX_STATE:
      write_known = 1'b1;
      default: write_known = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      bvalid_q <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      if (write_fire) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        bvalid_q <= 1'b1;
        s_axil_bresp <= write_known ? RESP_OKAY : RESP_SLVERR;
      end else if (bvalid_q && s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  logic write_ctrl;
  logic write_error;
  logic write_event;
  logic write_push;
  logic soft_reset_request;
  logic restart_request;
  logic [31:0] written;

  assign written = merge(32'h0, w_data, write_mask);
  assign write_ctrl = write_fire && (write_addr == ADDR_CTRL);
  assign write_error = write_fire && (write_addr == ADDR_ERROR);
  assign write_event = write_fire && (write_addr == ADDR_EVENT);
  assign write_push = write_fire && (write_addr == ADDR_JOB_PUSH);
  assign soft_reset_request = write_ctrl && written[0] && (phase == PHASE_RUN);
  assign restart_request = write_ctrl && written[1] && (phase == PHASE_FLUSH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_job_prb <= '0;
      reg_job_cfg <= '0;
      reg_job_lll <= 32'(DEFAULT_SWAP_CAP);
      reg_job_win <= '0;
      reg_job_tag <= '0;
      reg_irq_err_en <= '0;
      reg_irq_evt_en <= '0;
      ctx_addr <= '0;
    end else if (write_fire) begin
      case (write_addr)
        ADDR_JOB_PRB: reg_job_prb <= merge(reg_job_prb, w_data, write_mask) & MASK_JOB_PRB;
        ADDR_JOB_CFG: reg_job_cfg <= merge(reg_job_cfg, w_data, write_mask) & MASK_JOB_CFG;
        ADDR_JOB_LLL: reg_job_lll <= merge(reg_job_lll, w_data, write_mask) & MASK_JOB_LLL;
        ADDR_JOB_WIN: reg_job_win <= merge(reg_job_win, w_data, write_mask) & MASK_JOB_WIN;
        ADDR_JOB_TAG: reg_job_tag <= merge(reg_job_tag, w_data, write_mask) & MASK_JOB_TAG;
        ADDR_IRQ_ERR_EN:
        reg_irq_err_en <= merge(reg_irq_err_en, w_data, write_mask) & MASK_IRQ_ERR_EN;
        ADDR_IRQ_EVT_EN:
        reg_irq_evt_en <= merge(reg_irq_evt_en, w_data, write_mask) & MASK_IRQ_EVT_EN;
        ADDR_CTX_ADDR: ctx_addr <= merge(ctx_addr, w_data, write_mask) & MASK_CTX_ADDR;
        default: ;
      endcase
    end
  end

  // JOB VALIDATION
  job_desc_t                   push_desc;
  logic                        desc_valid;
  logic                        table_full;
  logic                        table_empty;
  logic      [       SLOT_W:0] table_count;
  logic      [     SLOT_W-1:0] push_slot;
  logic                        push_accept;
  logic                        push_invalid;
  logic                        push_full;
  logic                        push_blocked;
  logic      [PRB_W+SYM_W+4:0] job_res;

  assign push_desc.tag = job_tag;
  assign push_desc.win_base = job_win_base;
  assign push_desc.bank = job_bank;
  assign push_desc.swap_cap = job_swap_cap;
  assign push_desc.pass = pass_e'(job_pass);
  assign push_desc.k = job_k;
  assign push_desc.modulation = mod_e'(job_modulation);
  assign push_desc.ports = job_ports;
  assign push_desc.layers = job_layers;
  assign push_desc.symbols = job_symbols;
  assign push_desc.prb_count = job_prb_count;
  assign push_desc.first_prb = job_first_prb;

  // The RE count of a job is PRB count times 12 times symbols, built from shifts and adds.
  assign job_res = ((PRB_W + SYM_W + 5)'(job_prb_count) * (PRB_W + SYM_W + 5)'(job_symbols)) * 12;

  always_comb begin
    desc_valid = 1'b1;
    if (job_prb_count == '0) desc_valid = 1'b0;
    if ((32'(job_first_prb) + 32'(job_prb_count)) > 32'(NUM_PRB_P)) desc_valid = 1'b0;
    if (job_symbols == '0 || job_symbols > SYM_W'(MAX_SYMBOLS)) desc_valid = 1'b0;
    if (job_layers == '0 || job_layers > LAYER_W'(MAX_LAYERS)) desc_valid = 1'b0;
    if (job_ports == '0 || job_ports > PORT_W'(MAX_PORTS)) desc_valid = 1'b0;
    if (PORT_W'(job_layers) > job_ports) desc_valid = 1'b0;
    if (job_k == '0 || job_k > K_W'(MAX_K)) desc_valid = 1'b0;
    if (job_pass == PASS_RSVD) desc_valid = 1'b0;
    if (job_pass == PASS_STORE || job_pass == PASS_RESCORE) begin
      if (!ITER_EN) desc_valid = 1'b0;
      if (32'(job_res) > 32'(WINDOW_RES_P)) desc_valid = 1'b0;
    end
  end

  assign push_blocked = write_push && (phase != PHASE_RUN);
  assign push_invalid = write_push && !push_blocked && !desc_valid;
  assign push_full = write_push && !push_blocked && desc_valid && table_full;
  assign push_accept = write_push && !push_blocked && desc_valid && !table_full;

  tgl_job_table #(
      .DEPTH  (JOB_DEPTH_P),
      .CLIENTS(JOB_CLIENTS)
  ) u_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl.dp_reset),
      .push     (push_accept),
      .push_desc(push_desc),
      .full     (table_full),
      .empty    (table_empty),
      .count    (table_count),
      .push_slot(push_slot),
      .client   (job)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_slot <= '0;
      last_slot_valid <= 1'b0;
    end else if (push_accept) begin
      last_slot <= push_slot;
      last_slot_valid <= 1'b1;
    end
  end

  // WAIT STATUS
  // The oldest job is found by counting the jobs that left the table, the way each side counts the
  // jobs it has passed. A held m_llr is reported once the channel side has passed the oldest job and
  // no input side waits for it, because a priori beats that are not waited for are stopped only by the
  // rescored output. The wait and seq inputs leave ingress and egress from registers, one cycle
  // late, so the oldest job's seq and rescore count are kept one cycle late as well. The code needs no
  // register of its own, because the read data register samples it.
  localparam int OLDEST = JOB_CLIENTS - 1;

  logic  [JOB_SEQ_W-1:0] oldest_seq;
  logic  [JOB_SEQ_W-1:0] rescore_left;  // rescore jobs that left the table
  logic                  oldest_leaves;  // the oldest job left the table in the cycle before
  logic                  oldest_rescore;
  logic                  wait_clear;  // a reset in the cycle before
  logic                  ch_open;
  logic                  re_open;
  logic                  apr_open;
  wait_e                 wait_next;
  wait_e                 wait_code;

  assign ch_open  = (evt.ch_seq == oldest_seq);
  assign re_open  = (evt.re_seq == oldest_seq);
  assign apr_open = oldest_rescore && (evt.apr_done == rescore_left);

  always_comb begin
    if (ch_open && (evt.ch_waiting != WAIT_NONE)) wait_next = evt.ch_waiting;
    else if (apr_open && evt.apr_waiting) wait_next = WAIT_S_APR;
    else if (re_open) wait_next = evt.re_waiting;
    else if (!ch_open && evt.llr_held) wait_next = WAIT_EGRESS;
    else wait_next = WAIT_NONE;
  end

  assign wait_code = wait_clear ? WAIT_NONE : wait_next;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      oldest_seq <= '0;
      rescore_left <= '0;
      oldest_leaves <= 1'b0;
      oldest_rescore <= 1'b0;
      wait_clear <= 1'b1;
    end else begin
      oldest_leaves <= job[OLDEST].valid && job[OLDEST].advance;
      oldest_rescore <= job[OLDEST].valid && (job[OLDEST].desc.pass == PASS_RESCORE);
      wait_clear <= 1'b0;
      if (oldest_leaves) oldest_seq <= oldest_seq + 1'b1;
      if (oldest_leaves && oldest_rescore) rescore_left <= rescore_left + 1'b1;
    end
  end

  // SOFT RESET SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_RUN;
      reset_count <= '0;
    end else begin
      case (phase)
        PHASE_RUN: if (soft_reset_request) phase <= PHASE_DRAIN;
        PHASE_DRAIN:
        if (ctl.drain_done) begin
          phase <= PHASE_RESET;
          reset_count <= '0;
        end
        PHASE_RESET: begin
          reset_count <= reset_count + 1'b1;
          if (int'(reset_count) == SOFT_RESET_CYCLES - 1) phase <= PHASE_FLUSH;
        end
        PHASE_FLUSH: if (restart_request) phase <= PHASE_RUN;
        default: phase <= PHASE_RUN;
      endcase
    end
  end

  assign ctl.drain_req = (phase == PHASE_DRAIN);
  assign ctl.dp_reset = (phase == PHASE_RESET);
  assign ctl.flush = (phase == PHASE_FLUSH);

  // STICKY BITS AND COUNTERS
  logic [ERROR_BITS-1:0] error_set;
  logic [EVENT_BITS-1:0] event_set;

  always_comb begin
    error_set = '0;
    error_set[ERR_DESC_INVALID] = push_invalid;
    error_set[ERR_TABLE_FULL] = push_full;
    error_set[ERR_PUSH_BLOCKED] = push_blocked;
    error_set[ERR_RE_EARLY_LAST] = evt.re_early_last;
    error_set[ERR_RE_LATE_LAST] = evt.re_late_last;
    error_set[ERR_CH_EARLY_LAST] = evt.ch_early_last;
    error_set[ERR_CH_LATE_LAST] = evt.ch_late_last;
    error_set[ERR_APR_EARLY_LAST] = evt.apr_early_last;
    error_set[ERR_APR_LATE_LAST] = evt.apr_late_last;
    error_set[ERR_LLL_CAP] = evt.lll_cap;
    error_set[ERR_LLL_OVERFLOW] = evt.lll_overflow;
    error_set[ERR_LLL_DEGENERATE] = evt.lll_degenerate;
    event_set = '0;
    event_set[0] = evt.job_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_bits <= '0;
      event_bits <= '0;
      count_re_in <= '0;
      count_re_out <= '0;
      count_matrix <= '0;
      count_job_done <= '0;
      count_lll_cap <= '0;
    end else begin
      error_bits <= (error_bits & ~(write_error ? ERROR_BITS'(written) : '0)) | error_set;
      event_bits <= (event_bits & ~(write_event ? EVENT_BITS'(written) : '0)) | event_set;
      if (evt.re_in) count_re_in <= count_re_in + 1'b1;
      if (evt.re_out) count_re_out <= count_re_out + 1'b1;
      if (evt.matrix_in) count_matrix <= count_matrix + 1'b1;
      if (evt.job_done) count_job_done <= count_job_done + 1'b1;
      if (evt.lll_cap) count_lll_cap <= count_lll_cap + 1'b1;
    end
  end

  // Outputs are gated with the reset so that none is high in the first cycle of a reset.
  logic irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= ((error_bits & irq_err_en) != '0) || ((event_bits & irq_evt_en) != '0);
  end

  assign irq = rst_n && irq_q;

  // READ CHANNEL
  typedef enum logic [1:0] {
    READ_IDLE  = 2'd0,
    READ_FETCH = 2'd1,
    READ_RESP  = 2'd2
  } read_state_e;

  localparam logic [3:0] RB_FIELD_STATE = 4'hF;

  read_state_e        read_state;
  logic        [31:0] read_value;
  logic               read_fetches;
  logic        [31:0] fetch_addr;  // CTX_ADDR at the AR handshake
  logic               read_known;
  logic        [31:0] status_value;

  assign s_axil_arready = rst_n && (read_state == READ_IDLE);
  assign s_axil_rvalid = rst_n && (read_state == READ_RESP);

  assign read_fetches = ({s_axil_araddr[AXIL_AW-1:2], 2'b00} == ADDR_CTX_DATA)
      || ({s_axil_araddr[AXIL_AW-1:2], 2'b00} == ADDR_CTX_STATE);
  assign status_value = {
    6'd0, 10'(table_count), 9'd0, 3'(wait_code), table_full, table_empty, 2'(phase)
  };

  always_comb begin
    read_known = 1'b1;
    read_value = '0;
    case ({
      s_axil_araddr[AXIL_AW-1:2], 2'b00
    })
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: read_value = {16'(NUM_PRB_P), 14'd0, ITER_EN, LR_EN};
      ADDR_CTRL: read_value = '0;
      ADDR_STATUS: read_value = status_value;
      ADDR_ERROR: read_value = 32'(error_bits);
      ADDR_EVENT: read_value = 32'(event_bits);
      ADDR_IRQ_ERR_EN: read_value = reg_irq_err_en;
      ADDR_IRQ_EVT_EN: read_value = reg_irq_evt_en;
      ADDR_JOB_PRB: read_value = reg_job_prb;
      ADDR_JOB_CFG: read_value = reg_job_cfg;
      ADDR_JOB_LLL: read_value = reg_job_lll;
      ADDR_JOB_WIN: read_value = reg_job_win;
      ADDR_JOB_TAG: read_value = reg_job_tag;
      ADDR_JOB_PUSH: read_value = '0;
      ADDR_JOB_LAST: read_value = {last_slot_valid, 22'd0, last_slot};
      ADDR_CNT_RE_IN: read_value = count_re_in;
      ADDR_CNT_RE_OUT: read_value = count_re_out;
      ADDR_CNT_MATRIX: read_value = count_matrix;
      ADDR_CNT_JOB_DONE: read_value = count_job_done;
      ADDR_CNT_LLL_CAP: read_value = count_lll_cap;
      ADDR_CTX_ADDR: read_value = ctx_addr;
      ADDR_CTX_DATA: read_value = '0;
      ADDR_CTX_STATE: read_value = '0;
      default: read_known = 1'b0;
    endcase
  end

  // CTX_DATA and CTX_STATE are fetched from the context store, which serves them between its own loads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state   <= READ_IDLE;
      s_axil_rresp <= RESP_OKAY;
    end else begin
      case (read_state)
        READ_IDLE:
        if (s_axil_arvalid) begin
          s_axil_rresp <= read_known ? RESP_OKAY : RESP_SLVERR;
          if (read_fetches) read_state <= READ_FETCH;
          else read_state <= READ_RESP;
        end
        READ_FETCH: if (rb.ack) read_state <= READ_RESP;
        READ_RESP: if (s_axil_rready) read_state <= READ_IDLE;
        default: read_state <= READ_IDLE;
      endcase
    end
  end

  // The fetch keeps the address of its AR handshake, because a CTX_ADDR write that lands during the fetch
  // would otherwise change the store's request before its ack.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_addr <= '0;
    end else if (read_state == READ_IDLE && s_axil_arvalid) begin
      if ({s_axil_araddr[AXIL_AW-1:2], 2'b00} == ADDR_CTX_STATE) begin
        fetch_addr <= {ctx_addr[31:16], RB_FIELD_STATE, ctx_addr[11:0]};
      end else begin
        fetch_addr <= ctx_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_state == READ_IDLE && s_axil_arvalid) begin
      s_axil_rdata <= read_value;
    end else if (read_state == READ_FETCH && rb.ack) begin
      s_axil_rdata <= rb.data;
    end
  end

  // Field 15 of the readback address selects the state word of the context.
  assign rb.req  = (read_state == READ_FETCH);
  assign rb.addr = fetch_addr;

endmodule
