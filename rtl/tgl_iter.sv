// Iterative pass: candidate window, rescore job reads and the rescoring of each RE.
module tgl_iter
  import tgl_pkg::*;
#(
    parameter int RSC_JOBS = 4,  // rescore jobs handed over and not yet read to the end
    parameter int ENTRY_DEPTH = 4,  // window entries read ahead of their a priori LLRs
    parameter int OUT_DEPTH = 12  // rescored REs in the pipeline and the output queue
) (
    input logic clk,
    input logic rst_n,

    tgl_ctl_if.unit        ctl,
    tgl_store_if.sink      store,
    tgl_rsc_if.sink        rsc,
    tgl_apr_if.iter        apr,
    tgl_iter_res_if.source res
);

  localparam int JOB_CNT_W = $clog2(RSC_JOBS + 1);
  localparam int ENTRY_CNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int STORE_COUNT_W = $clog2(JOB_DEPTH * WINDOW_RES) + 1;
  localparam int BYTES_W = $clog2(MAX_LAYERS * 8 + 1);

  typedef struct packed {
    logic [MAX_K-1:0]              cand_valid;
    logic [MAX_K-1:0][LABEL_W-1:0] bits;
    logic [MAX_K-1:0][DELTA_W-1:0] delta;
    logic [LLR_SCALE_W-1:0]        scale;
    logic [PERM_W-1:0]             perm;
    logic [LAYER_W-1:0]            layers;
    mod_e                          modulation;
    logic [K_W-1:0]                k;
    logic                          erasure;
    logic                          error;       // the RE's matrix had a framing error
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // Entry as queued for rescoring, shape checked against the descriptor
  typedef struct packed {
    logic [MAX_K-1:0]              cand_valid;
    logic [MAX_K-1:0][LABEL_W-1:0] bits;
    logic [MAX_K-1:0][DELTA_W-1:0] delta;
    logic [LLR_SCALE_W-1:0]        scale;
    logic [PERM_W-1:0]             perm;
    logic [K_W-1:0]                k;
    logic                          refused;     // LLR 0 and tuser[8]
    logic                          error;
  } queued_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic [TAG_W-1:0]         tag;
    logic [WIN_W-1:0]         win_base;
    logic [WIN_W:0]           count;
    logic [LAYER_W-1:0]       layers;
    mod_e                     modulation;
    logic [STORE_COUNT_W-1:0] store_mark;
  } job_t;

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [TAG_W-1:0]    tag;
    logic [RE_IDX_W-1:0] re_index;
    logic [WIN_W-1:0]    win_addr;
    logic [LAYER_W-1:0]  layers;
    mod_e                modulation;
    logic                last_of_job;
  } read_meta_t;

  typedef struct packed {
    queued_t    entry;
    read_meta_t meta;
  } read_t;

  typedef struct packed {
    re_sb_t            sb;
    logic [PERM_W-1:0] perm;
    logic              job_error;
  } side_t;

  logic reset;

  assign reset = !rst_n || ctl.dp_reset;

  // STORE WRITES
  // Store beats are registered and always win the window port. They come at most once per RE slot,
  // so the reads keep at least three of every four cycles.
  logic                       write_valid;
  logic   [        WIN_W-1:0] write_addr;
  entry_t                     write_entry;
  logic   [STORE_COUNT_W-1:0] store_written;
  logic   [   WINDOW_RES-1:0] entry_written;  // valid bit of every window entry

  always_ff @(posedge clk) begin
    if (reset) begin
      write_valid   <= 1'b0;
      store_written <= '0;
      entry_written <= '0;
    end else begin
      write_valid <= store.valid && (store.sb.pass == PASS_STORE);
      if (write_valid) begin
        store_written <= store_written + 1'b1;
        entry_written[write_addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store.valid) begin
      write_addr <= store.sb.win_addr;
      write_entry <= '{
          cand_valid: store.cand_valid,
          bits: store.bits,
          delta: store.delta,
          scale: store.scale,
          perm: store.perm,
          layers: store.sb.layers,
          modulation: store.sb.modulation,
          k: store.sb.k,
          erasure: store.sb.erasure,
          error: store.sb.error && !store.sb.erasure
      };
    end
  end

  // RESCORE JOBS
  logic                 job_push;
  logic                 job_pop;
  logic                 job_valid;
  logic [JOB_CNT_W-1:0] job_count;
  job_t                 new_job;
  job_t                 head_job;

  assign job_push = rsc.valid && rsc.ready;
  assign new_job = '{
          slot: rsc.slot,
          tag: rsc.tag,
          win_base: rsc.win_base,
          count: rsc.count,
          layers: rsc.layers,
          modulation: rsc.modulation,
          store_mark: rsc.store_mark
      };

  tgl_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(RSC_JOBS)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl.dp_reset),
      .push     (job_push),
      .push_data(new_job),
      .pop      (job_pop),
      .head     (head_job),
      .valid    (job_valid),
      .room     (rsc.ready),
      .count    (job_count)
  );

  // READER
  // The head job reads once every store RE listed before it has been written. The check is
  // registered and cleared with each pop, so it always belongs to the current head.
  logic       [STORE_COUNT_W-1:0] store_lead;
  logic                           order_ok;
  logic       [          WIN_W:0] read_index;
  logic       [        WIN_W-1:0] read_addr;
  logic                           read_last;
  logic                           read_go;
  logic                           read_q;
  read_meta_t                     read_meta;
  logic                           read_written;  // valid bit of the entry being read
  logic       [  ENTRY_CNT_W-1:0] entry_used;  // reads issued and not yet rescored
  logic                           issue;

  assign store_lead = store_written - head_job.store_mark;
  assign read_addr = head_job.win_base + read_index[WIN_W-1:0];
  assign read_last = (read_index + 1'b1) == head_job.count;
  assign read_go = order_ok && !write_valid && (entry_used != ENTRY_CNT_W'(ENTRY_DEPTH));
  assign job_pop = read_go && read_last;
  assign rsc.done = job_pop;

  always_ff @(posedge clk) begin
    if (reset) begin
      order_ok <= 1'b0;
      read_index <= '0;
      read_q <= 1'b0;
      entry_used <= '0;
    end else begin
      order_ok <= job_valid && !job_pop && !store_lead[STORE_COUNT_W-1];
      if (read_go) read_index <= read_last ? '0 : read_index + 1'b1;
      read_q <= read_go;
      entry_used <= entry_used + ENTRY_CNT_W'(read_go) - ENTRY_CNT_W'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_meta <= '{
          slot: head_job.slot,
          tag: head_job.tag,
          re_index: RE_IDX_W'(read_index),
          win_addr: read_addr,
          layers: head_job.layers,
          modulation: head_job.modulation,
          last_of_job: read_last
      };
      read_written <= entry_written[read_addr];
    end
  end

  // WINDOW
  logic    [ENTRY_W-1:0] window_rdata;
  entry_t                read_entry;
  queued_t               queued_entry;

  tgl_ram_sp #(
      .DEPTH(WINDOW_RES),
      .WIDTH(ENTRY_W)
  ) u_window (
      .clk  (clk),
      .en   (write_valid || read_go),
      .we   (write_valid),
      .addr (write_valid ? write_addr : read_addr),
      .wdata(write_entry),
      .rdata(window_rdata)
  );

  assign read_entry = window_rdata;

  // An entry that was never written, holds an erasure or has another shape than the descriptor is
  // refused. It leaves like an erasure, with LLR 0 and tuser[8], whatever its list holds.
  always_comb begin
    queued_entry = '{
        cand_valid: read_entry.cand_valid,
        bits: read_entry.bits,
        delta: read_entry.delta,
        scale: read_entry.scale,
        perm: read_entry.perm,
        k: read_entry.k,
        refused: 1'b0,
        error: read_entry.error
    };
    if (!read_written || read_entry.erasure || (read_entry.layers != read_meta.layers)
        || (read_entry.modulation != read_meta.modulation)) begin
      queued_entry.refused = 1'b1;
      queued_entry.error   = 1'b0;
    end
  end

  // ENTRY QUEUE AND A PRIORI REQUESTS
  read_t                        read_item;
  read_t                        head_item;
  logic       [ENTRY_CNT_W-1:0] entry_count;
  logic                         entry_valid;
  logic                         entry_room;
  queued_t                      entry_head;
  read_meta_t                   meta_head;
  logic       [    BYTES_W-1:0] read_bytes;

  always_comb begin
    case (read_meta.modulation)
      MOD_QPSK: read_bytes = BYTES_W'(read_meta.layers) << 1;
      MOD_QAM16: read_bytes = BYTES_W'(read_meta.layers) << 2;
      MOD_QAM64: read_bytes = (BYTES_W'(read_meta.layers) << 2) + (BYTES_W'(read_meta.layers) << 1);
      default: read_bytes = BYTES_W'(read_meta.layers) << 3;
    endcase
  end

  assign apr.req_valid = read_q;
  assign apr.req_bytes = read_bytes;
  assign apr.req_last = read_meta.last_of_job;

  assign read_item = '{entry: queued_entry, meta: read_meta};
  assign entry_head = head_item.entry;
  assign meta_head = head_item.meta;

  tgl_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl.dp_reset),
      .push     (read_q),
      .push_data(read_item),
      .pop      (issue),
      .head     (head_item),
      .valid    (entry_valid),
      .room     (entry_room),
      .count    (entry_count)
  );

  // ISSUE
  // The sideband waits in the side queue from issue to output instead of riding through the
  // rescore pipeline. The queue counts the REs in the pipeline and in the output queue, so its room
  // is the credit for a new issue.
  logic  [OUT_CNT_W-1:0] out_used;
  logic                  out_room;
  logic                  out_pop;
  side_t                 issue_side;
  side_t                 out_side;
  logic                  side_valid;
  logic                  issue_erased;
  logic                  rescore_ready;

  assign issue = entry_valid && apr.rsp_valid && out_room && rescore_ready;
  assign apr.rsp_ready = issue;
  assign issue_erased = entry_head.refused || apr.rsp_missing;

  always_comb begin
    issue_side.perm = entry_head.perm;
    issue_side.job_error = apr.rsp_error;
    issue_side.sb = '{
        slot: meta_head.slot,
        tag: meta_head.tag,
        re_index: meta_head.re_index,
        bank: 1'b0,
        prb: '0,
        entry: 1'b0,
        lane: 1'b0,
        first_of_run: 1'b0,
        last_of_job: meta_head.last_of_job,
        erasure: issue_erased,
        error: entry_head.error,
        job_error: 1'b0,
        layers: meta_head.layers,
        ports: '0,
        modulation: meta_head.modulation,
        k: entry_head.k,
        pass: PASS_RESCORE,
        win_addr: meta_head.win_addr
    };
  end

  tgl_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(OUT_DEPTH)
  ) u_side_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl.dp_reset),
      .push     (issue),
      .push_data(issue_side),
      .pop      (out_pop),
      .head     (out_side),
      .valid    (side_valid),
      .room     (out_room),
      .count    (out_used)
  );

  // RESCORING
  logic                                  done_valid;
  logic [MAX_LAYERS-1:0][7:0][LLR_W-1:0] done_llr;

  tgl_iter_rescore u_rescore (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_reset     (ctl.dp_reset),
      .in_valid     (issue),
      .in_ready     (rescore_ready),
      .in_cand_valid(entry_head.cand_valid),
      .in_bits      (entry_head.bits),
      .in_delta     (entry_head.delta),
      .in_scale     (entry_head.scale),
      .in_perm      (entry_head.perm),
      .in_layers    (meta_head.layers),
      .in_modulation(meta_head.modulation),
      .in_apr       (apr.rsp_llr),
      .in_erased    (issue_erased),
      .out_valid    (done_valid),
      .out_llr      (done_llr)
  );

  // OUTPUT QUEUE
  // Both queues fill in issue order, so an RE's LLRs and its sideband leave their heads together.
  logic [MAX_LAYERS-1:0][7:0][LLR_W-1:0] out_llr;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_llr_room;

  assign out_pop = res.valid && res.ready;
  assign res.sb = out_side.sb;
  assign res.perm = out_side.perm;
  assign res.llr = out_llr;
  assign res.job_error = out_side.job_error;

  tgl_fifo #(
      .WIDTH($bits(out_llr)),
      .DEPTH(OUT_DEPTH)
  ) u_llr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl.dp_reset),
      .push     (done_valid),
      .push_data(done_llr),
      .pop      (out_pop),
      .head     (out_llr),
      .valid    (res.valid),
      .room     (out_llr_room),
      .count    (out_count)
  );

  // The bound checkers watch the counts, and the read-ahead limit keeps the entry queue from filling.
  logic unused_flags;

  assign unused_flags = ^{job_count, entry_room, entry_count, out_used, out_count, side_valid, out_llr_room};

endmodule
