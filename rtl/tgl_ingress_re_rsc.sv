// Rescore job handover to the iterative pass, and the interlock of store jobs against held windows.
module tgl_ingress_re_rsc
  import tgl_pkg::*;
#(
    parameter int RUN_RES_P = RUN_RES,
    parameter bit ITER_EN   = 1'b0,
    parameter int RSC_JOBS  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    // JOB AT THE POINTER
    input logic                job_valid,
    input logic  [ SLOT_W-1:0] job_slot,
    input pass_e               job_pass,
    input logic  [  TAG_W-1:0] job_tag,
    input logic  [  WIN_W-1:0] job_win_base,
    input logic  [  PRB_W-1:0] job_prb_count,
    input logic  [  SYM_W-1:0] job_symbols,
    input logic  [LAYER_W-1:0] job_layers,
    input mod_e                job_modulation,
    input logic                job_advance,

    // RUN GENERATOR
    input  logic gen_active,
    input  logic job_take,
    input  logic job_skip,
    output logic take_ok,

    tgl_rsc_if.source rsc
);

  logic reset;

  assign reset = !rst_n || dp_reset;

  if (ITER_EN) begin : g_iter
    localparam int RSC_PTR_W = $clog2(RSC_JOBS);
    localparam int RSC_CNT_W = RSC_PTR_W + 1;
    localparam int STORE_COUNT_W = $clog2(JOB_DEPTH * WINDOW_RES) + 1;

    typedef struct packed {
      logic [WIN_W-1:0] first;
      logic [WIN_W:0]   count;  // 1 to 2,048
    } range_t;

    if ((RSC_JOBS & (RSC_JOBS - 1)) != 0) begin : g_rsc_jobs_check
      $error("RSC_JOBS must be a power of two");
    end

    // A store or rescore job waits two cycles at the pointer: one for its RE count and one for the
    // overlap check. Both are cleared when the pointer moves.
    logic windowed;
    logic at_pointer;  // the job waits at the pointer, not taken this cycle
    logic count_valid;
    logic check_valid;
    logic [RE_IDX_W-1:0] count_q;
    logic overlap_q;
    range_t job_range;
    range_t ranges[RSC_JOBS];
    logic [RSC_PTR_W-1:0] range_wr;
    logic [RSC_PTR_W-1:0] range_rd;
    logic [RSC_CNT_W-1:0] range_count;
    logic range_room;
    logic handover;
    logic [STORE_COUNT_W-1:0] store_total;  // store REs of every job taken so far
    logic [RE_IDX_W-1:0] prb_symbols;
    logic overlap;

    assign windowed = (job_pass == PASS_STORE) || (job_pass == PASS_RESCORE);
    assign at_pointer = job_valid && !gen_active && windowed && !job_advance && !job_take;
    assign prb_symbols = RE_IDX_W'(job_prb_count) * RE_IDX_W'(job_symbols);
    assign job_range.first = job_win_base;
    assign job_range.count = (WIN_W + 1)'(count_q);
    assign range_room = range_count != RSC_CNT_W'(RSC_JOBS);
    assign handover = rsc.valid && rsc.ready;

    // Ranges wrap at 2,048, so each one is compared by its distance from the other's start.
    always_comb begin
      overlap = 1'b0;
      for (int index = 0; index < RSC_JOBS; index++) begin
        range_t             held;
        logic   [WIN_W-1:0] held_ahead;  // held start past the job start, modulo 2,048
        logic   [WIN_W-1:0] job_ahead;
        held = ranges[RSC_PTR_W'(range_rd+RSC_PTR_W'(index))];
        held_ahead = held.first - job_range.first;
        job_ahead = job_range.first - held.first;
        if ((RSC_CNT_W'(index) < range_count)
            && (((WIN_W + 1)'(held_ahead) < job_range.count)
            || ((WIN_W + 1)'(job_ahead) < held.count))) begin
          overlap = 1'b1;
        end
      end
    end

    always_comb begin
      if (!windowed) begin
        take_ok = 1'b1;
      end else if (job_pass == PASS_RESCORE) begin
        take_ok = check_valid && range_room && rsc.ready;
      end else begin
        take_ok = check_valid && !overlap_q;
      end
    end

    always_ff @(posedge clk) begin
      if (reset) begin
        count_valid <= 1'b0;
        check_valid <= 1'b0;
        overlap_q <= 1'b0;
        range_wr <= '0;
        range_rd <= '0;
        range_count <= '0;
        store_total <= '0;
      end else begin
        count_valid <= at_pointer;
        check_valid <= count_valid && at_pointer;
        overlap_q   <= overlap;
        if (handover) range_wr <= range_wr + 1'b1;
        if (rsc.done) range_rd <= range_rd + 1'b1;
        range_count <= range_count + RSC_CNT_W'(handover) - RSC_CNT_W'(rsc.done);
        if (job_take && (job_pass == PASS_STORE)) begin
          store_total <= store_total + STORE_COUNT_W'(count_q);
        end
      end
    end

    always_ff @(posedge clk) begin
      count_q <= prb_symbols * RE_IDX_W'(RUN_RES_P);
      if (handover) ranges[range_wr] <= job_range;
    end

    assign rsc.valid = job_skip;
    assign rsc.slot = job_slot;
    assign rsc.tag = job_tag;
    assign rsc.win_base = job_win_base;
    assign rsc.count = (WIN_W + 1)'(count_q);
    assign rsc.layers = job_layers;
    assign rsc.modulation = job_modulation;
    assign rsc.store_mark = store_total;
  end else begin : g_no_iter
    logic unused_rsc;
    logic unused_job;

    assign take_ok = 1'b1;
    assign rsc.valid = 1'b0;
    assign rsc.slot = '0;
    assign rsc.tag = '0;
    assign rsc.win_base = '0;
    assign rsc.count = '0;
    assign rsc.layers = '0;
    assign rsc.modulation = MOD_QPSK;
    assign rsc.store_mark = '0;
    assign unused_rsc = ^{rsc.ready, rsc.done};
    assign unused_job = ^{
        clk,
        reset,
        job_valid,
        job_slot,
        job_pass,
        job_tag,
        job_win_base,
        job_prb_count,
        job_symbols,
        job_layers,
        job_modulation,
        job_advance,
        gen_active,
        job_take,
        job_skip
    };
  end

endmodule
