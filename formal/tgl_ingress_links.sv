// Order invariants of RE ingress from the job port to admission, shared by the ingress and order harnesses.
module tgl_ingress_links
  import tgl_pkg::*;
#(
    parameter int RUN_RES_P = 4,
    parameter int MAX_PRB_COUNT = 2,
    parameter int MAX_JOB_SYMBOLS = 2,
    parameter int JOBS_AHEAD = 4,
    parameter int FIFO_DEPTH = 2,
    parameter int RUN_DEPTH = 2,
    localparam int RE_COUNT_W = $clog2(MAX_PRB_COUNT * RUN_RES_P * MAX_JOB_SYMBOLS + 1),
    localparam int AHEAD_W = $clog2(JOBS_AHEAD)
) (
    input logic                  clk,
    input logic                  checking,
    input logic                  offer_q,  // the offered job was offered a cycle earlier too
    input job_desc_t             job_desc,
    input logic [    SLOT_W-1:0] job_slot,
    input logic [RE_COUNT_W-1:0] job_count,  // REs of the offered job
    input logic                  re_valid,
    input re_sb_t                re_sb,

    // Reference jobs, listed from jobs_first up to jobs_wr
    input logic [    SLOT_W-1:0] exp_slot  [JOBS_AHEAD],
    input logic [     TAG_W-1:0] exp_tag   [JOBS_AHEAD],
    input logic [RE_COUNT_W-1:0] exp_count [JOBS_AHEAD],
    input logic [   LAYER_W-1:0] exp_layers[JOBS_AHEAD],
    input mod_e                  exp_mod   [JOBS_AHEAD],
    input logic [     AHEAD_W:0] jobs_first,
    input logic [     AHEAD_W:0] jobs_wr,
    input logic [     AHEAD_W:0] admit_job,  // job and RE index of the next RE to be admitted
    input logic [  RE_IDX_W-1:0] admit_index
);

  // Induction needs every place between the job port and admission tied to its reference job: the
  // offered job, the run generator, the queued runs, the binder, the RE FIFO and the admitted RE.
  // The walk below visits them in RE order, and each place must continue where the one before
  // ended. Runs carry no run number, so a shadow of each queued run's job and run number is kept.
  // RE ingress is reached by hierarchical names through u_ingress, which each harness must name so.
  localparam int ORD_W = $clog2(MAX_PRB_COUNT * MAX_JOB_SYMBOLS + 1);
  localparam int RUN_SLOT_W = (RUN_DEPTH > 1) ? $clog2(RUN_DEPTH) : 1;
  localparam int FIFO_PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam int Y_W = MAX_PORTS * 2 * DATA_W;  // RE samples below the sideband in a FIFO entry
  localparam int SB_W = $bits(re_sb_t);
  localparam int QUEUED_W = $clog2(RUN_DEPTH) + 1;

  logic [     ORD_W-1:0] gen_ord;  // runs of the generated job already listed
  logic [     AHEAD_W:0] run_ref    [RUN_DEPTH];
  logic [     ORD_W-1:0] run_ord    [RUN_DEPTH];
  logic [     AHEAD_W:0] offered_ref;  // the job at the port
  logic [     ORD_W-1:0] gen_done;
  logic [  QUEUED_W-1:0] queued;
  logic [     AHEAD_W:0] jobs_held;

  always_ff @(posedge clk) begin
    if (u_ingress.job_take) begin
      gen_ord <= '0;
    end else if (u_ingress.gen_push) begin
      gen_ord <= gen_ord + 1'b1;
    end
    if (u_ingress.gen_push) begin
      run_ref[u_ingress.run_wr[RUN_SLOT_W-1:0]] <= jobs_wr - 1'b1;
      run_ord[u_ingress.run_wr[RUN_SLOT_W-1:0]] <= gen_ord;
    end
  end

  assign offered_ref = jobs_wr - 1'b1;
  assign jobs_held = jobs_wr - jobs_first;
  assign gen_done = ORD_W'((SYM_W'(job_desc.symbols - 1'b1) - u_ingress.gen_sym_left) * job_desc.prb_count
      + (u_ingress.gen_prb_span - u_ingress.gen_prb_left));
  assign queued = QUEUED_W'(u_ingress.run_wr - u_ingress.run_bind);

  // CURSOR HELPERS
  function automatic logic held_job(input logic [AHEAD_W:0] job_ref);
    return (AHEAD_W + 1)'(job_ref - jobs_first) < jobs_held;
  endfunction

  function automatic logic is_last(input logic [AHEAD_W:0] job_ref, input logic [RE_IDX_W-1:0] index);
    return index == RE_IDX_W'(exp_count[job_ref[AHEAD_W-1:0]] - 1'b1);
  endfunction

  // Job and RE index of the RE after the one at job_ref and index, packed in that order.
  function automatic logic [AHEAD_W+RE_IDX_W:0] next_re(input logic [AHEAD_W:0] job_ref,
                                                        input logic [RE_IDX_W-1:0] index, input logic last);
    return last ? {job_ref + 1'b1, RE_IDX_W'(0)} : {job_ref, index + 1'b1};
  endfunction

  function automatic logic sb_matches(input re_sb_t sb, input logic [AHEAD_W:0] job_ref,
                                      input logic [RE_IDX_W-1:0] index);
    logic [AHEAD_W-1:0] entry;
    entry = job_ref[AHEAD_W-1:0];
    return held_job(job_ref) && sb.slot == exp_slot[entry] && sb.tag == exp_tag[entry]
        && sb.layers == exp_layers[entry] && sb.modulation == exp_mod[entry] && sb.re_index == index
        && index < RE_IDX_W'(exp_count[entry]) && sb.last_of_job == is_last(job_ref, index);
  endfunction

  // WALK
  always_comb begin
    logic [AHEAD_W:0]    cursor_job;
    logic [RE_IDX_W-1:0] cursor_index;
    logic [ORD_W-1:0]    cursor_ord;
    logic [AHEAD_W:0]    end_job;
    logic [ORD_W-1:0]    end_ord;

    if (checking) begin
      // Offered job
      if (offer_q && job_desc.pass != PASS_RESCORE) begin
        assert (jobs_held != '0);
        assert (exp_slot[offered_ref[AHEAD_W-1:0]] == job_slot);
        assert (exp_tag[offered_ref[AHEAD_W-1:0]] == job_desc.tag);
        assert (exp_layers[offered_ref[AHEAD_W-1:0]] == job_desc.layers);
        assert (exp_mod[offered_ref[AHEAD_W-1:0]] == job_desc.modulation);
        assert (exp_count[offered_ref[AHEAD_W-1:0]] == job_count);
      end

      // Run generator
      if (u_ingress.gen_active) begin
        assert (offer_q && job_desc.pass != PASS_RESCORE);
        assert (u_ingress.gen_job.slot == job_slot && u_ingress.gen_job.tag == job_desc.tag);
        assert (u_ingress.gen_job.layers == job_desc.layers);
        assert (u_ingress.gen_job.modulation == job_desc.modulation);
        assert (u_ingress.gen_prb_span == job_desc.prb_count - 1'b1);
        assert (u_ingress.gen_prb_left <= u_ingress.gen_prb_span);
        assert (u_ingress.gen_sym_left < job_desc.symbols);
        assert (gen_ord == gen_done);
        assert (u_ingress.gen_first == (gen_ord == '0));
        end_job = offered_ref;
        end_ord = gen_ord;
      end else if (offer_q && job_desc.pass != PASS_RESCORE) begin
        end_job = offered_ref;
        end_ord = '0;
      end else begin
        end_job = jobs_wr;
        end_ord = '0;
      end

      // RE FIFO
      assert (u_ingress.u_fifo.count <= ($clog2(FIFO_DEPTH + 1))'(FIFO_DEPTH));
      assert (FIFO_PTR_W'((u_ingress.u_fifo.rd_ptr + u_ingress.u_fifo.count) % FIFO_DEPTH)
              == u_ingress.u_fifo.wr_ptr);

      // Walk from the admitted RE to the generator
      if (admit_job != jobs_wr) assert (admit_index < RE_IDX_W'(exp_count[admit_job[AHEAD_W-1:0]]));
      cursor_job = admit_job;
      cursor_index = admit_index;
      if (re_valid) {cursor_job, cursor_index} = next_re(cursor_job, cursor_index, re_sb.last_of_job);
      for (int position = 0; position < FIFO_DEPTH; position++) begin
        re_sb_t              sb;
        logic [FIFO_PTR_W:0] slot;
        slot = (FIFO_PTR_W + 1)'(u_ingress.u_fifo.rd_ptr) + (FIFO_PTR_W + 1)'(position);
        if (slot >= (FIFO_PTR_W + 1)'(FIFO_DEPTH)) slot = slot - (FIFO_PTR_W + 1)'(FIFO_DEPTH);
        sb = re_sb_t'(u_ingress.u_fifo.slots[slot[FIFO_PTR_W-1:0]][Y_W+:SB_W]);
        if (($clog2(FIFO_DEPTH + 1))'(position) < u_ingress.u_fifo.count) begin
          assert (sb_matches(sb, cursor_job, cursor_index));
          {cursor_job, cursor_index} = next_re(cursor_job, cursor_index, sb.last_of_job);
        end
      end

      // Binder and queued runs
      assert (queued <= QUEUED_W'(RUN_DEPTH));
      if (queued == '0) begin
        assert (u_ingress.bind_sc == '0);
        assert (cursor_job == end_job && cursor_index == RE_IDX_W'(end_ord) * RE_IDX_W'(RUN_RES_P));
      end else begin
        logic [RUN_SLOT_W-1:0] slot;
        slot = u_ingress.run_bind[RUN_SLOT_W-1:0];
        assert (run_ref[slot] == cursor_job);
        assert (cursor_index == RE_IDX_W'(run_ord[slot]) * RE_IDX_W'(RUN_RES_P) + RE_IDX_W'(u_ingress.bind_sc));
        if (!(u_ingress.runs[slot].first_of_job && u_ingress.bind_sc == '0)) begin
          assert (u_ingress.bind_index == cursor_index);
        end
      end
      cursor_ord = '0;
      for (int position = 0; position < RUN_DEPTH; position++) begin
        logic [RUN_SLOT_W-1:0] slot;
        logic [AHEAD_W-1:0]    entry;
        slot = u_ingress.run_bind[RUN_SLOT_W-1:0] + RUN_SLOT_W'(position);
        entry = run_ref[slot][AHEAD_W-1:0];
        if (QUEUED_W'(position) < queued) begin
          if (position != 0) assert (run_ref[slot] == cursor_job && run_ord[slot] == cursor_ord);
          assert (held_job(run_ref[slot]));
          assert (u_ingress.runs[slot].slot == exp_slot[entry] && u_ingress.runs[slot].tag == exp_tag[entry]);
          assert (u_ingress.runs[slot].layers == exp_layers[entry]);
          assert (u_ingress.runs[slot].modulation == exp_mod[entry]);
          assert (u_ingress.runs[slot].first_of_job == (run_ord[slot] == '0));
          assert ((RE_IDX_W'(run_ord[slot]) + 1'b1) * RE_IDX_W'(RUN_RES_P) <= RE_IDX_W'(exp_count[entry]));
          assert (u_ingress.runs[slot].last_of_job
                  == ((RE_IDX_W'(run_ord[slot]) + 1'b1) * RE_IDX_W'(RUN_RES_P) == RE_IDX_W'(exp_count[entry])));
          if (u_ingress.runs[slot].last_of_job) begin
            cursor_job = run_ref[slot] + 1'b1;
            cursor_ord = '0;
          end else begin
            cursor_job = run_ref[slot];
            cursor_ord = run_ord[slot] + 1'b1;
          end
        end
      end
      if (queued != '0) assert (cursor_job == end_job && cursor_ord == end_ord);
    end
  end

endmodule
