// Window order, queue and stream checks of the iterative pass, bound into every instance.
module tgl_iter_check
  import tgl_pkg::*;
#(
    parameter int RSC_JOBS = 4,
    parameter int ENTRY_DEPTH = 4,
    parameter int OUT_DEPTH = 12,
    parameter int STORE_COUNT_W = $clog2(JOB_DEPTH * WINDOW_RES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    input logic                                             store_valid,
    input pass_e                                            store_pass,
    input logic                                             rsc_valid,
    input logic                                             rsc_ready,
    input logic   [                             SLOT_W-1:0] rsc_slot,
    input logic   [                              WIN_W-1:0] rsc_win_base,
    input logic   [                                WIN_W:0] rsc_count,
    input logic   [                            LAYER_W-1:0] rsc_layers,
    input mod_e                                             rsc_modulation,
    input logic   [                      STORE_COUNT_W-1:0] rsc_store_mark,
    input logic                                             rsc_done,
    input logic                                             apr_req_valid,
    input logic                                             apr_req_ready,
    input logic                                             apr_rsp_valid,
    input logic                                             apr_rsp_ready,
    input logic                                             res_valid,
    input logic                                             res_ready,
    input re_sb_t                                           res_sb,
    input logic   [$bits(re_sb_t)+PERM_W+MAX_LAYERS*64-1:0] res_beat,

    input logic                             write_valid,
    input logic [                WIN_W-1:0] write_addr,
    input logic [        STORE_COUNT_W-1:0] store_written,
    input logic [           WINDOW_RES-1:0] entry_written,
    input logic                             read_go,
    input logic [                  WIN_W:0] read_index,
    input logic [   $clog2(RSC_JOBS+1)-1:0] job_count,
    input logic [$clog2(ENTRY_DEPTH+1)-1:0] entry_used,
    input logic [$clog2(ENTRY_DEPTH+1)-1:0] entry_count,
    input logic                             issue,
    input logic                             rescore_ready,
    input logic                             done_valid,
    input logic [  $clog2(OUT_DEPTH+1)-1:0] out_used,
    input logic [  $clog2(OUT_DEPTH+1)-1:0] out_count
);

  localparam int TRACK = 32;  // rescore jobs handed over and not yet output
  localparam int TRACK_W = $clog2(TRACK);
  localparam int RESCORE_LATENCY = 18;

  logic reset;

  assign reset = !rst_n || dp_reset;

  // REFERENCE COPY OF THE JOBS
  // The checker keeps its own list of handed-over jobs, so ranges, marks and output counts are
  // checked against what was handed over rather than against the queue they check.
  logic [        WIN_W-1:0] track_base                                   [TRACK];
  logic [          WIN_W:0] track_count                                  [TRACK];
  logic [STORE_COUNT_W-1:0] track_mark                                   [TRACK];
  logic [       SLOT_W-1:0] track_slot                                   [TRACK];
  logic [      LAYER_W-1:0] track_layers                                 [TRACK];
  mod_e                     track_modulation                             [TRACK];
  logic [      TRACK_W-1:0] push_ptr;
  logic [      TRACK_W-1:0] read_ptr;  // job whose reads are in progress
  logic [      TRACK_W-1:0] out_ptr;  // job whose REs leave next
  logic [          WIN_W:0] out_index;
  logic [        TRACK_W:0] handed;

  always_ff @(posedge clk) begin
    if (reset) begin
      push_ptr <= '0;
      read_ptr <= '0;
      out_ptr <= '0;
      out_index <= '0;
      handed <= '0;
    end else begin
      if (rsc_valid && rsc_ready) push_ptr <= push_ptr + 1'b1;
      if (rsc_done) read_ptr <= read_ptr + 1'b1;
      if (res_valid && res_ready) begin
        if (res_sb.last_of_job) begin
          out_ptr   <= out_ptr + 1'b1;
          out_index <= '0;
        end else begin
          out_index <= out_index + 1'b1;
        end
      end
      handed <= handed + (TRACK_W + 1)'(rsc_valid && rsc_ready)
          - (TRACK_W + 1)'(res_valid && res_ready && res_sb.last_of_job);
    end
  end

  always_ff @(posedge clk) begin
    if (rsc_valid && rsc_ready) begin
      track_base[push_ptr] <= rsc_win_base;
      track_count[push_ptr] <= rsc_count;
      track_mark[push_ptr] <= rsc_store_mark;
      track_slot[push_ptr] <= rsc_slot;
      track_layers[push_ptr] <= rsc_layers;
      track_modulation[push_ptr] <= rsc_modulation;
    end
  end

  // WINDOW ORDER
  logic [STORE_COUNT_W-1:0] read_lead;

  assign read_lead = store_written - track_mark[read_ptr];

  assert property (@(posedge clk) disable iff (reset) read_go |-> !read_lead[STORE_COUNT_W-1])
  else
    $error(
        "window read of rescore slot %0d before its earlier store REs were written",
        track_slot[read_ptr]
    );

  assert property (@(posedge clk) disable iff (reset)
      read_go |-> 32'(read_index) < 32'(track_count[read_ptr]))
  else $error("window read past the end of the rescore job");

  // A write numbered at or above a job's mark comes from a later store job, and it must not land on an
  // entry that job still has to read.
  logic clobber;

  always_comb begin
    clobber = 1'b0;
    for (int index = 0; index < TRACK; index++) begin
      logic [      TRACK_W-1:0] job;
      logic [STORE_COUNT_W-1:0] lead;
      int                       first;
      int                       left;
      job   = TRACK_W'(read_ptr + TRACK_W'(index));
      lead  = store_written - track_mark[job];
      first = int'(track_base[job]) + ((index == 0) ? int'(read_index) : 0);
      left  = int'(track_count[job]) - ((index == 0) ? int'(read_index) : 0);
      if (TRACK_W'(index) < TRACK_W'(push_ptr - read_ptr) && !lead[STORE_COUNT_W-1]
          && ((int'(write_addr) - first) & (WINDOW_RES - 1)) < left) begin
        clobber = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (reset) write_valid |-> !clobber)
  else
    $error(
        "store write to window entry %0d that an earlier rescore job has yet to read", write_addr
    );

  assert property (@(posedge clk) disable iff (reset) store_valid |-> store_pass == PASS_STORE)
  else $error("store beat of an RE that is not in a store job");

  // QUEUES
  assert property (@(posedge clk) disable iff (reset) 32'(job_count) <= RSC_JOBS)
  else $error("rescore job queue overflow");

  assert property (@(posedge clk) disable iff (reset) rsc_done |-> job_count != '0)
  else $error("rescore job finished with none queued");

  assert property (@(posedge clk) disable iff (reset)
      32'(entry_used) <= ENTRY_DEPTH && entry_count <= entry_used)
  else $error("entry queue overflow");

  assert property (@(posedge clk) disable iff (reset) 32'(out_used) <= OUT_DEPTH && out_count <= out_used)
  else $error("output queue overflow");

  // The side queue is filled at issue and the LLR queue at the end of the pipeline, and the two meet
  // by position. That holds only while every issued RE leaves the pipeline once, in order.
  assert property (@(posedge clk) disable iff (reset) issue |-> ##RESCORE_LATENCY done_valid)
  else $error("issued RE did not leave the rescore pipeline %0d cycles later", RESCORE_LATENCY);

  assert property (@(posedge clk) disable iff (reset) done_valid |-> $past(issue, RESCORE_LATENCY))
  else $error("rescore pipeline output without an issue %0d cycles before", RESCORE_LATENCY);

  // RESCORE PIPELINE
  // Each RE takes two cycles of the arithmetic, so the pipeline is busy for exactly the cycle after an
  // issue and its outputs are at least two cycles apart.
  assert property (@(posedge clk) disable iff (reset) issue |-> rescore_ready)
  else $error("RE issued while the rescore pipeline was busy");

  assert property (@(posedge clk) disable iff (reset) issue |=> !rescore_ready)
  else $error("rescore pipeline ready in the second cycle of an RE");

  assert property (@(posedge clk) disable iff (reset) !rescore_ready |-> $past(issue))
  else $error("rescore pipeline busy without an RE in its first cycle");

  assert property (@(posedge clk) disable iff (reset) done_valid |=> !done_valid)
  else $error("rescore pipeline outputs in consecutive cycles");

  assert property (@(posedge clk) disable iff (reset) !$isunknown(rescore_ready))
  else $error("rescore pipeline ready unknown");

  assert property (@(posedge clk) disable iff (reset) 32'(handed) <= TRACK)
  else $error("checker job list overflow");

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (reset)
      rsc_valid && !rsc_ready |=> rsc_valid && $stable(
      {rsc_slot, rsc_win_base, rsc_count, rsc_layers, rsc_modulation, rsc_store_mark}
  ))
  else $error("rescore job withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (reset) apr_req_valid |-> apr_req_ready)
  else $error("a priori request refused");

  assert property (@(posedge clk) disable iff (reset) apr_rsp_ready |-> apr_rsp_valid)
  else $error("a priori response taken without one");

  assert property (@(posedge clk) disable iff (reset) res_valid && !res_ready |=> res_valid && $stable(
      res_beat
  ))
  else $error("rescored RE withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (reset) !$isunknown(
      {res_valid, rsc_ready, rsc_done, apr_rsp_ready}
  ))
  else $error("control output of the iterative pass unknown");

  // ONE OUTPUT PER RE
  assert property (@(posedge clk) disable iff (reset) res_valid && res_ready |-> handed != '0 &&
      res_sb.slot == track_slot[out_ptr] && 32'(res_sb.re_index) == 32'(out_index) &&
      res_sb.last_of_job == (32'(out_index) + 1 == 32'(track_count[out_ptr])))
  else
    $error(
        "rescored RE %0d of slot %0d out of order, or a job with the wrong RE count",
        res_sb.re_index,
        res_sb.slot
    );

  assert property (@(posedge clk) disable iff (reset) res_valid |-> handed != '0 &&
      res_sb.layers == track_layers[out_ptr] && res_sb.modulation == track_modulation[out_ptr])
  else $error("rescored RE of slot %0d not in the shape of its descriptor", res_sb.slot);

  // VALID BITS
  assert property (@(posedge clk) reset |=> entry_written == '0)
  else $error("window valid bits not cleared by the reset");

  // COVERAGE
  cover property (@(posedge clk) rsc_valid && !read_go && job_count != '0 && read_lead[STORE_COUNT_W-1]);
  cover property (@(posedge clk) write_valid && job_count != '0);
  cover property (@(posedge clk) res_valid && !res_ready);
  cover property (@(posedge clk) 32'(job_count) == RSC_JOBS);
  cover property (@(posedge clk) res_valid && res_sb.erasure && !res_sb.last_of_job);
  cover property (@(posedge clk) res_valid && res_sb.error && !res_sb.erasure);
  cover property (@(posedge clk) issue ##2 issue);
  cover property (@(posedge clk) apr_rsp_valid && !apr_rsp_ready && !rescore_ready);

endmodule

bind tgl_iter tgl_iter_check #(
    .RSC_JOBS   (RSC_JOBS),
    .ENTRY_DEPTH(ENTRY_DEPTH),
    .OUT_DEPTH  (OUT_DEPTH)
) u_iter_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_reset      (ctl.dp_reset),
    .store_valid   (store.valid),
    .store_pass    (store.sb.pass),
    .rsc_valid     (rsc.valid),
    .rsc_ready     (rsc.ready),
    .rsc_slot      (rsc.slot),
    .rsc_win_base  (rsc.win_base),
    .rsc_count     (rsc.count),
    .rsc_layers    (rsc.layers),
    .rsc_modulation(rsc.modulation),
    .rsc_store_mark(rsc.store_mark),
    .rsc_done      (rsc.done),
    .apr_req_valid (apr.req_valid),
    .apr_req_ready (apr.req_ready),
    .apr_rsp_valid (apr.rsp_valid),
    .apr_rsp_ready (apr.rsp_ready),
    .res_valid     (res.valid),
    .res_ready     (res.ready),
    .res_sb        (res.sb),
    .res_beat      ({res.sb, res.perm, res.llr}),
    .write_valid   (write_valid),
    .write_addr    (write_addr),
    .store_written (store_written),
    .entry_written (entry_written),
    .read_go       (read_go),
    .read_index    (read_index),
    .job_count     (job_count),
    .entry_used    (entry_used),
    .entry_count   (entry_count),
    .issue         (issue),
    .rescore_ready (rescore_ready),
    .done_valid    (done_valid),
    .out_used      (out_used),
    .out_count     (out_count)
);
