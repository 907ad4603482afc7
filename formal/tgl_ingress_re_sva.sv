// Job order, RE numbering and framing checks of RE ingress, bound into every instance.
module tgl_ingress_re_sva
  import tgl_pkg::*;
#(
    parameter int JOBS_AHEAD = 8
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    input logic              job_valid,
    input logic              job_advance,
    input logic [SLOT_W-1:0] job_slot,
    input job_desc_t         job_desc,

    input logic   re_valid,
    input re_sb_t re_sb
);

  localparam int PTR_W = $clog2(JOBS_AHEAD);
  localparam int RE_COUNT_W = PRB_W + SYM_W + $clog2(RUN_RES);
  localparam int SC_W = $clog2(RUN_RES);

  logic reset;

  assign reset = !rst_n || dp_reset;

  // EXPECTED JOBS
  logic [    SLOT_W-1:0] exp_slot  [JOBS_AHEAD];
  logic [     TAG_W-1:0] exp_tag   [JOBS_AHEAD];
  logic [RE_COUNT_W-1:0] exp_count [JOBS_AHEAD];
  logic [       PTR_W:0] jobs_wr;
  logic [       PTR_W:0] jobs_rd;
  logic [       PTR_W:0] jobs_held;
  logic [   PTR_W-1:0]   head;
  logic                  job_enter;
  logic                  offered;  // the job at the pointer was already offered

  // A job is listed when it is first offered, because the REs of its first runs can be admitted
  // before RE ingress advances past it.
  always_ff @(posedge clk) begin
    if (reset) offered <= 1'b0;
    else offered <= job_valid && !job_advance;
  end

  assign job_enter = job_valid && !offered && job_desc.pass != PASS_RESCORE;
  assign jobs_held = jobs_wr - jobs_rd;
  assign head = jobs_rd[PTR_W-1:0];

  always_ff @(posedge clk) begin
    if (job_enter) begin
      exp_slot[jobs_wr[PTR_W-1:0]]  <= job_slot;
      exp_tag[jobs_wr[PTR_W-1:0]]   <= job_desc.tag;
      exp_count[jobs_wr[PTR_W-1:0]] <= RE_COUNT_W'(job_desc.prb_count) * RE_COUNT_W'(RUN_RES) *
          RE_COUNT_W'(job_desc.symbols);
    end
  end

  // ADMITTED RES
  logic [RE_IDX_W-1:0] exp_index;
  logic [    SC_W-1:0] exp_sc;

  always_ff @(posedge clk) begin
    if (reset) begin
      jobs_wr <= '0;
      jobs_rd <= '0;
      exp_index <= '0;
      exp_sc <= '0;
    end else begin
      if (job_enter) jobs_wr <= jobs_wr + 1'b1;
      if (re_valid && re_sb.last_of_job) begin
        jobs_rd <= jobs_rd + 1'b1;
        exp_index <= '0;
        exp_sc <= '0;
      end else if (re_valid) begin
        exp_index <= exp_index + 1'b1;
        exp_sc <= (exp_sc == SC_W'(RUN_RES - 1)) ? '0 : exp_sc + 1'b1;
      end
    end
  end

  // ORDER AND NUMBERING
  assert property (@(posedge clk) disable iff (reset) jobs_held <= (PTR_W + 1)'(JOBS_AHEAD))
  else $error("more than %0d jobs taken ahead of their REs", JOBS_AHEAD);

  assert property (@(posedge clk) disable iff (reset) re_valid |-> jobs_held != '0)
  else $error("RE admitted with no job taken");

  assert property (@(posedge clk) disable iff (reset) re_valid |->
      re_sb.slot == exp_slot[head] && re_sb.tag == exp_tag[head])
  else $error("RE of slot %0d admitted out of job order", re_sb.slot);

  assert property (@(posedge clk) disable iff (reset) re_valid |-> re_sb.re_index == exp_index)
  else $error("RE index %0d, expected %0d", re_sb.re_index, exp_index);

  assert property (@(posedge clk) disable iff (reset) re_valid |->
      re_sb.last_of_job == (exp_index == RE_IDX_W'(exp_count[head] - 1'b1)))
  else $error("last_of_job not on the job's last RE");

  assert property (@(posedge clk) disable iff (reset) re_valid |-> re_sb.first_of_run == (exp_sc == '0))
  else $error("first_of_run not every %0d REs", RUN_RES);

  // COVERAGE
  cover property (@(posedge clk) re_valid && re_sb.last_of_job && jobs_held > (PTR_W + 1)'(1));

endmodule

bind tgl_ingress_re tgl_ingress_re_sva u_ingress_re_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .dp_reset   (dp_reset),
    .job_valid  (job.valid),
    .job_advance(job.advance),
    .job_slot   (job.slot),
    .job_desc   (job.desc),
    .re_valid   (re.valid),
    .re_sb      (re.sb)
);
