module tb_prep_timer #(
  parameter int LIMIT = 1024
) (
  input logic   clk,
  input logic   rst_n,
  input longint cycle,
  input logic   ch_tvalid,
  input logic   ch_tready,
  input logic   ch_tlast,
  input logic   dp_reset,
  input logic   flush,
  input logic   ctx_ready
);
  import tb_pkg::fail;
  import tb_pkg::note;

  longint last_beat_cycles[$];  // matrices whose context is not READY yet
  longint worst = -1;
  longint worst_last_beat;
  int contexts;
  int over_limit;
  int dropped;

  // Contexts become READY in matrix order, so each pulse belongs to the oldest waiting matrix. A pulse in
  // the same cycle as a last beat belongs to an older matrix and is paired first.
  always @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      dropped += last_beat_cycles.size();
      last_beat_cycles.delete();
    end else begin
      if (ctx_ready) begin
        if (last_beat_cycles.size() == 0)
          fail($sformatf("cycle %0d: a context became READY with no matrix waiting", cycle));
        else pair(last_beat_cycles.pop_front());
      end

      // Beats taken while flushing are dropped by the design and start no context.
      if (ch_tvalid && ch_tready && ch_tlast && !flush) last_beat_cycles.push_back(cycle);
    end
  end

  function automatic void pair(longint last_beat);
    longint took = cycle - last_beat;
    contexts++;
    if (took > worst) begin
      worst = took;
      worst_last_beat = last_beat;
    end
    if (took > LIMIT) begin
      over_limit++;
      note($sformatf("prep timer: context %0d READY %0d cycles after its last s_ch beat at cycle %0d", contexts - 1,
                     took, last_beat));
    end
  endfunction

  // The limit holds at one matrix per TARGET_MATRIX_INTERVAL cycles, so it is enforced only when the channel
  // source was paced at that rate. Faster sources queue matrices in front of the reduction.
  function automatic void report(bit enforce);
    if (dropped > 0) note($sformatf("prep timer: %0d matrices dropped by a reset before READY", dropped));
    if (last_beat_cycles.size() > 0)
      fail($sformatf("%0d matrices never reached READY, the oldest last beat at cycle %0d", last_beat_cycles.size(),
                     last_beat_cycles[0]));
    if (contexts == 0) begin
      note("prep timer: no context was prepared");
      return;
    end
    if (enforce) $display("FIGURE ctx_prep_worst %0d cycles", worst);
    else note($sformatf("prep timer: worst %0d cycles with an unpaced channel source", worst));
    note($sformatf("prep timer: %0d contexts, the worst from the last beat at cycle %0d", contexts, worst_last_beat));
    if (over_limit > 0 && !enforce)
      note($sformatf("prep timer: %0d contexts above %0d cycles with an unpaced channel source, not checked",
                     over_limit, LIMIT));
    if (over_limit > 0 && enforce)
      fail($sformatf("%0d contexts took more than %0d cycles from the last s_ch beat to READY, the worst %0d",
                     over_limit, LIMIT, worst));
  endfunction
endmodule
