// Counts the admission slots that RE ingress loses to PRB runs whose context is not ready.
module tb_admission_monitor (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic head_valid,
    input logic head_first,  // the head RE starts a PRB run
    input logic pace_ok,
    input logic credit_ok,
    input logic run_ok,
    input logic admit_first,
    input logic query_ready,  // the pending run's context reads READY for its job
    input logic trigger
);
  import tb_pkg::*;

  longint cycle;
  longint query_cycle = -1;  // first cycle the pending run's context read READY
  longint triggered_ready = -1;  // the same for the run triggered last
  bit     waited;  // the head run lost an admission slot

  // The trigger of a run always comes before its first RE is admitted, and only one run is triggered at a
  // time, so the READY cycle of the triggered run belongs to the next run admitted.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n || dp_reset) begin
      query_cycle = -1;
      triggered_ready = -1;
      waited = 0;
    end else begin
      if (query_ready && query_cycle < 0) query_cycle = cycle;
      if (trigger) begin
        triggered_ready = query_cycle;
        query_cycle = -1;
      end
      if (head_valid && head_first && pace_ok && credit_ok && !run_ok) begin
        tb_env::context_wait_slots++;
        if (!waited) begin
          tb_env::runs_waited++;
          if (tb_env::first_waited_run < 0) tb_env::first_waited_run = tb_env::runs_admitted;
        end
        waited = 1;
      end
      if (admit_first) begin
        if (waited && triggered_ready >= 0) ready_to_admission(cycle - triggered_ready);
        tb_env::runs_admitted++;
        waited = 0;
      end
    end
  end

  function automatic void ready_to_admission(longint cycles);
    if (tb_env::ready_admit_min < 0 || cycles < tb_env::ready_admit_min) tb_env::ready_admit_min = cycles;
    if (cycles > tb_env::ready_admit_max) tb_env::ready_admit_max = cycles;
  endfunction
endmodule

// The netlist simulation has no RE ingress module, and there the bind finds no target and counts nothing.
bind tgl_ingress_re tb_admission_monitor u_admission_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .dp_reset(dp_reset),
    .head_valid(head_valid),
    .head_first(head_sb.first_of_run),
    .pace_ok(pace_ok),
    .credit_ok(credit_ok),
    .run_ok(run_ok),
    .admit_first(admit_first),
    .query_ready(pend_valid && !trigger_q && (ctx.state == CTX_READY) && (ctx.owner == pend_slot)),
    .trigger(trigger_q)
);
