// RE ingress: assembles REs, binds them to jobs and PRB runs, and paces admission into rotation.
module tgl_ingress_re
  import tgl_pkg::*;
#(
    parameter int RE_CREDITS_P = RE_CREDITS,
    parameter int RUN_RES_P = RUN_RES,  // REs of a PRB run
    parameter int LOAD_LEAD_P = LOAD_LEAD,
    parameter int FIFO_DEPTH = 4,  // below RUN_RES_P, so the binder never passes an untriggered run
    parameter int RUN_DEPTH = 4,
    parameter bit ITER_EN = 1'b0,
    parameter int RSC_JOBS = 4  // rescore jobs the iterative pass holds
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic flush,
    input logic s_re_tvalid,
    output logic s_re_tready,
    input logic [AXIS_W-1:0] s_re_tdata,
    input logic s_re_tlast,
    tgl_job_if.client job,
    tgl_ctx_re_if.ingress ctx,
    tgl_re_if.source re,
    tgl_credit_if.ingress credit,
    tgl_rsc_if.source rsc,
    output logic re_in,
    output logic early_last,
    output logic late_last,
    output logic [JOB_SEQ_W-1:0] job_seq,  // oldest job the side still holds
    output wait_e waiting  // WAIT_S_RE, WAIT_CTX, WAIT_EGRESS or WAIT_NONE
);

  localparam int SC_W = $clog2(RUN_RES_P);
  localparam int RUN_PTR_W = $clog2(RUN_DEPTH) + 1;
  localparam int CREDIT_W = $clog2(RE_CREDITS_P + 1);
  localparam int LEAD_W = $clog2(LOAD_LEAD_P + 1);
  localparam int PACE_W = $clog2(RE_CYCLES + 1);
  localparam int WORD_W = 2 * DATA_W;
  localparam int HALF_PORTS = MAX_PORTS / 2;

  typedef logic [MAX_PORTS-1:0][WORD_W-1:0] y_t;

  typedef struct packed {
    logic [JOB_SEQ_W-1:0] seq;
    re_sb_t               sb;
    y_t                   y;
  } re_entry_t;

  typedef struct packed {
    logic [JOB_SEQ_W-1:0] seq;
    logic [SLOT_W-1:0]    slot;
    logic [TAG_W-1:0]     tag;
    logic [WIN_W-1:0]     win_base;
    logic                 bank;
    logic [PRB_W-1:0]     prb;
    logic                 entry;
    logic                 first_of_job;
    logic                 last_of_job;
    logic [LAYER_W-1:0]   layers;
    logic [PORT_W-1:0]    ports;
    mod_e                 modulation;
    logic [K_W-1:0]       k;
    pass_e                pass;
  } run_t;

  typedef enum logic [1:0] {
    BIND_NORMAL,
    BIND_ERASE,
    BIND_DROP
  } bind_mode_e;

  if ((RUN_DEPTH & (RUN_DEPTH - 1)) != 0) begin : g_run_depth_check
    $error("RUN_DEPTH must be a power of two");
  end

  if (FIFO_DEPTH >= RUN_RES_P) begin : g_fifo_depth_check
    $error("FIFO_DEPTH must stay below RUN_RES_P");
  end

  logic reset;
  logic live;

  assign reset = !rst_n || dp_reset;
  assign live  = rst_n && !dp_reset;

  // RUN QUEUE
  run_t                 runs                                          [RUN_DEPTH];
  logic [RUN_PTR_W-1:0] run_wr;
  logic [RUN_PTR_W-1:0] run_pend;  // next run to load for its trigger
  logic [RUN_PTR_W-1:0] run_bind;  // run of the RE being bound
  logic                 run_room;
  logic                 bind_valid;
  run_t                 bind_run;

  assign run_room   = (run_wr - run_bind) != RUN_PTR_W'(RUN_DEPTH);
  assign bind_valid = run_wr != run_bind;
  assign bind_run   = runs[run_bind[RUN_PTR_W-2:0]];

  // RUN GENERATOR
  // Runs are listed from the descriptors ahead of the REs, because the next run's trigger is due
  // LOAD_LEAD_P cycles before its first RE arrives, possibly in the next job. The job pointer
  // therefore advances once the job's last run is listed.
  logic                 gen_active;
  run_t                 gen_job;  // fields that hold for every run of the job
  logic [    PRB_W-1:0] gen_first_prb;
  logic [JOB_SEQ_W-1:0] gen_seq;
  logic [    PRB_W-1:0] gen_prb;
  logic [    PRB_W-1:0] gen_prb_left;
  logic [    PRB_W-1:0] gen_prb_span;  // prb_count - 1
  logic [    SYM_W-1:0] gen_sym_left;
  logic                 gen_first;
  logic                 gen_entry;
  logic                 gen_push;
  logic                 gen_last;
  logic                 job_take;
  logic                 job_skip;

  logic                 take_ok;

  assign job_take = !gen_active && job.valid && take_ok;
  assign job_skip = job_take && (job.desc.pass == PASS_RESCORE);
  assign gen_push = gen_active && run_room;
  assign gen_last = (gen_prb_left == '0) && (gen_sym_left == '0);
  assign job.advance = job_skip || (gen_push && gen_last);

  always_ff @(posedge clk) begin
    if (reset) begin
      gen_active <= 1'b0;
      gen_seq <= '0;
      gen_entry <= 1'b0;
      run_wr <= '0;
    end else begin
      if (job_take && !job_skip) begin
        gen_active <= 1'b1;
      end else if (gen_push && gen_last) begin
        gen_active <= 1'b0;
      end
      if (job_skip || (gen_push && gen_last)) begin
        gen_seq <= gen_seq + 1'b1;
      end
      if (gen_push) begin
        gen_entry <= !gen_entry;
        run_wr <= run_wr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      gen_job <= '{
          seq: '0,
          slot: job.slot,
          tag: job.desc.tag,
          win_base: job.desc.win_base,
          bank: job.desc.bank,
          prb: '0,
          entry: 1'b0,
          first_of_job: 1'b0,
          last_of_job: 1'b0,
          layers: job.desc.layers,
          ports: job.desc.ports,
          modulation: job.desc.modulation,
          k: job.desc.k,
          pass: job.desc.pass
      };
      gen_first_prb <= job.desc.first_prb;
      gen_prb <= job.desc.first_prb;
      gen_prb_left <= job.desc.prb_count - 1'b1;
      gen_prb_span <= job.desc.prb_count - 1'b1;
      gen_sym_left <= job.desc.symbols - 1'b1;
      gen_first <= 1'b1;
    end else if (gen_push) begin
      gen_first <= 1'b0;
      if (gen_prb_left == '0) begin
        gen_prb <= gen_first_prb;
        gen_prb_left <= gen_prb_span;
        gen_sym_left <= gen_sym_left - 1'b1;
      end else begin
        gen_prb <= gen_prb + 1'b1;
        gen_prb_left <= gen_prb_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_push) begin
      runs[run_wr[RUN_PTR_W-2:0]] <= gen_job;
      runs[run_wr[RUN_PTR_W-2:0]].seq <= gen_seq;
      runs[run_wr[RUN_PTR_W-2:0]].prb <= gen_prb;
      runs[run_wr[RUN_PTR_W-2:0]].entry <= gen_entry;
      runs[run_wr[RUN_PTR_W-2:0]].first_of_job <= gen_first;
      runs[run_wr[RUN_PTR_W-2:0]].last_of_job <= gen_last;
    end
  end

  // RESCORE HANDOVER AND STORE INTERLOCK
  tgl_ingress_re_rsc #(
      .RUN_RES_P(RUN_RES_P),
      .ITER_EN  (ITER_EN),
      .RSC_JOBS (RSC_JOBS)
  ) u_rsc (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_reset      (dp_reset),
      .job_valid     (job.valid),
      .job_slot      (job.slot),
      .job_pass      (job.desc.pass),
      .job_tag       (job.desc.tag),
      .job_win_base  (job.desc.win_base),
      .job_prb_count (job.desc.prb_count),
      .job_symbols   (job.desc.symbols),
      .job_layers    (job.desc.layers),
      .job_modulation(job.desc.modulation),
      .job_advance   (job.advance),
      .gen_active    (gen_active),
      .job_take      (job_take),
      .job_skip      (job_skip),
      .take_ok       (take_ok),
      .rsc           (rsc)
  );

  // RE FIFO
  re_entry_t                            bind_entry;
  re_entry_t                            head_entry;
  logic      [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic                                 fifo_room;
  logic                                 fifo_push;
  logic                                 head_valid;
  re_sb_t                               head_sb;
  logic                                 admit;

  assign head_sb = head_entry.sb;

  // The FIFO checker bound into tgl_fifo watches the occupancy.
  logic unused_fifo_count;

  assign unused_fifo_count = ^fifo_count;

  // BINDER
  bind_mode_e                bind_mode;
  logic                      bind_half;  // first beat held
  logic       [  AXIS_W-1:0] bind_first_beat;
  logic       [    SC_W-1:0] bind_sc;  // subcarrier within the run
  logic       [RE_IDX_W-1:0] bind_index;
  logic       [   WIN_W-1:0] bind_win;
  logic                      beat;
  logic                      drop_beat;
  logic                      job_last_re;
  logic                      bind_erasure;
  logic                      bind_error;
  logic                      bind_early;
  logic                      bind_late;
  re_sb_t                    bind_sb;
  y_t                        bind_y;
  logic       [RE_IDX_W-1:0] re_index;
  logic       [   WIN_W-1:0] win_addr;

  always_comb begin
    s_re_tready = 1'b0;
    if (live) begin
      if (flush || (bind_mode == BIND_DROP)) begin
        s_re_tready = 1'b1;
      end else if (bind_mode == BIND_NORMAL) begin
        s_re_tready = bind_valid && fifo_room;
      end
    end
  end

  assign beat = s_re_tvalid && s_re_tready && !flush && (bind_mode == BIND_NORMAL);
  assign drop_beat = s_re_tvalid && s_re_tready && !flush && (bind_mode == BIND_DROP);
  assign job_last_re = bind_run.last_of_job && (bind_sc == SC_W'(RUN_RES_P - 1));

  // An RE is pushed on its second beat, on a first beat with TLAST, or as an erasure after an
  // early TLAST.
  always_comb begin
    fifo_push = 1'b0;
    bind_erasure = 1'b0;
    bind_error = 1'b0;
    bind_early = 1'b0;
    bind_late = 1'b0;
    if (beat) begin
      if (!bind_half) begin
        if (s_re_tlast) begin
          fifo_push = 1'b1;
          bind_erasure = 1'b1;
          bind_error = 1'b1;
          bind_early = 1'b1;
        end
      end else begin
        fifo_push = 1'b1;
        if (job_last_re) begin
          bind_late = !s_re_tlast;
        end else begin
          bind_early = s_re_tlast;
        end
      end
    end else if (bind_mode == BIND_ERASE) begin
      fifo_push = bind_valid && fifo_room;
      bind_erasure = 1'b1;
      bind_error = 1'b1;
    end
  end

  assign re_index = (bind_run.first_of_job && (bind_sc == '0)) ? '0 : bind_index;
  assign win_addr = (bind_run.first_of_job && (bind_sc == '0)) ? bind_run.win_base : bind_win;

  always_comb begin
    bind_sb = '{
        slot: bind_run.slot,
        tag: bind_run.tag,
        re_index: re_index,
        bank: bind_run.bank,
        prb: bind_run.prb,
        entry: bind_run.entry,
        lane: 1'b0,
        first_of_run: bind_sc == '0,
        last_of_job: job_last_re,
        erasure: bind_erasure,
        error: bind_error,
        job_error: bind_late,
        layers: bind_run.layers,
        ports: bind_run.ports,
        modulation: bind_run.modulation,
        k: bind_run.k,
        pass: bind_run.pass,
        win_addr: win_addr
    };
    for (int port = 0; port < MAX_PORTS; port++) begin
      if (bind_erasure || (PORT_W'(port) >= bind_run.ports)) begin
        bind_y[port] = '0;
      end else if (port < HALF_PORTS) begin
        bind_y[port] = bind_first_beat[WORD_W*port+:WORD_W];
      end else begin
        bind_y[port] = s_re_tdata[WORD_W*(port-HALF_PORTS)+:WORD_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      bind_mode <= BIND_NORMAL;
      bind_half <= 1'b0;
      bind_sc   <= '0;
      run_bind  <= '0;
    end else begin
      if (beat && !bind_half && !s_re_tlast) begin
        bind_half <= 1'b1;
      end else if (fifo_push) begin
        bind_half <= 1'b0;
      end

      if (fifo_push) begin
        if (bind_sc == SC_W'(RUN_RES_P - 1)) begin
          bind_sc  <= '0;
          run_bind <= run_bind + 1'b1;
        end else begin
          bind_sc <= bind_sc + 1'b1;
        end
      end

      case (bind_mode)
        BIND_NORMAL: begin
          if (bind_early && !job_last_re) begin
            bind_mode <= BIND_ERASE;
          end else if (bind_late) begin
            bind_mode <= BIND_DROP;
          end
        end
        BIND_ERASE: begin
          if (fifo_push && job_last_re) begin
            bind_mode <= BIND_NORMAL;
          end
        end
        default: begin
          if (drop_beat && s_re_tlast) begin
            bind_mode <= BIND_NORMAL;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat && !bind_half) begin
      bind_first_beat <= s_re_tdata;
    end
    if (fifo_push) begin
      bind_index <= re_index + 1'b1;
      bind_win   <= win_addr + 1'b1;
    end
  end

  // FIFO STORAGE
  assign bind_entry = '{seq: bind_run.seq, sb: bind_sb, y: bind_y};

  tgl_fifo #(
      .WIDTH($bits(re_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (dp_reset),
      .push     (fifo_push),
      .push_data(bind_entry),
      .pop      (admit),
      .head     (head_entry),
      .valid    (head_valid),
      .room     (fifo_room),
      .count    (fifo_count)
  );

  // RUN TRIGGER
  // The query port shows the pending run. A READY context owned by the run's job stays so until
  // that job's last RE is detected, so the registered answer is still true when the trigger fires.
  logic              pend_valid;
  logic              pend_load;
  logic              pend_bank;
  logic [ PRB_W-1:0] pend_prb;
  logic [SLOT_W-1:0] pend_slot;
  logic              pend_entry;
  logic              pend_ready;
  logic              trigger_q;
  logic              trigger_go;
  logic              outstanding;  // a trigger whose run has not started
  logic [LEAD_W-1:0] lead_count;
  logic              admit_first;

  assign pend_load  = (!pend_valid || trigger_q) && (run_pend != run_wr);
  assign trigger_go = pend_valid && pend_ready && !trigger_q && (!outstanding || admit_first);

  always_ff @(posedge clk) begin
    if (reset) begin
      pend_valid <= 1'b0;
      pend_ready <= 1'b0;
      trigger_q <= 1'b0;
      outstanding <= 1'b0;
      lead_count <= LEAD_W'(LOAD_LEAD_P);
      run_pend <= '0;
    end else begin
      if (pend_load) begin
        pend_valid <= 1'b1;
        run_pend   <= run_pend + 1'b1;
      end else if (trigger_q) begin
        pend_valid <= 1'b0;
      end
      pend_ready <= pend_valid && !trigger_q && (ctx.state == CTX_READY) && (ctx.owner == pend_slot);
      trigger_q <= trigger_go;
      if (trigger_go) begin
        outstanding <= 1'b1;
      end else if (admit_first) begin
        outstanding <= 1'b0;
      end
      if (trigger_go) begin
        lead_count <= LEAD_W'(1);
      end else if (lead_count != LEAD_W'(LOAD_LEAD_P)) begin
        lead_count <= lead_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pend_load) begin
      pend_bank  <= runs[run_pend[RUN_PTR_W-2:0]].bank;
      pend_prb   <= runs[run_pend[RUN_PTR_W-2:0]].prb;
      pend_slot  <= runs[run_pend[RUN_PTR_W-2:0]].slot;
      pend_entry <= runs[run_pend[RUN_PTR_W-2:0]].entry;
    end
  end

  assign ctx.bank = pend_bank;
  assign ctx.prb = pend_prb;
  assign ctx.entry = pend_entry;
  assign ctx.trigger = trigger_q;

  // ADMISSION
  logic [CREDIT_W-1:0] credits;
  logic [  PACE_W-1:0] pace_count;
  logic                lane;
  logic                pace_ok;
  logic                credit_ok;
  logic                run_ok;

  assign pace_ok = pace_count == PACE_W'(RE_CYCLES);
  assign credit_ok = credits != '0;
  assign run_ok = !head_sb.first_of_run || (outstanding && (lead_count == LEAD_W'(LOAD_LEAD_P)));
  assign admit = head_valid && pace_ok && credit_ok && run_ok;
  assign admit_first = admit && head_sb.first_of_run;

  always_ff @(posedge clk) begin
    if (reset) begin
      credits <= CREDIT_W'(RE_CREDITS_P);
      pace_count <= PACE_W'(RE_CYCLES);
      lane <= 1'b0;
      re.valid <= 1'b0;
      re_in <= 1'b0;
    end else begin
      credits <= credits - CREDIT_W'(admit) + CREDIT_W'(credit.give);
      if (admit) begin
        pace_count <= PACE_W'(1);
      end else if (!pace_ok) begin
        pace_count <= pace_count + 1'b1;
      end
      if (admit) begin
        lane <= !lane;
      end
      re.valid <= admit;
      re_in <= admit;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      re.sb <= head_sb;
      re.sb.lane <= lane;
      re.y <= head_entry.y;
    end
  end

  // EVENTS
  always_ff @(posedge clk) begin
    if (reset) begin
      early_last <= 1'b0;
      late_last  <= 1'b0;
    end else begin
      early_last <= bind_early;
      late_last  <= bind_late;
    end
  end

  // WAIT STATUS
  // The binder takes the next RE while the head waits for its admission slot. A head with no
  // context or egress wait therefore reports s_re when the binder, still in the head's job, is
  // ready for a beat that is not presented.
  logic bind_starved;  // binder ready, no beat presented
  logic head_job_bound;  // binder still in the head's job

  assign bind_starved   = bind_valid && (bind_mode == BIND_NORMAL) && s_re_tready && !s_re_tvalid;
  assign head_job_bound = bind_run.seq == head_entry.seq;

  always_comb begin
    waiting = WAIT_NONE;
    if (head_valid) begin
      job_seq = head_entry.seq;
      if (head_sb.first_of_run && !outstanding) begin
        waiting = WAIT_CTX;
      end else if (!credit_ok) begin
        waiting = WAIT_EGRESS;
      end else if (bind_starved && head_job_bound) begin
        waiting = WAIT_S_RE;
      end
    end else if (bind_valid) begin
      job_seq = bind_run.seq;
      if ((bind_mode != BIND_ERASE) && !s_re_tvalid) begin
        waiting = WAIT_S_RE;
      end
    end else begin
      job_seq = gen_seq;
    end
  end

endmodule
