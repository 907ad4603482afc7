module tb_write_hold (
  input logic clk,
  input logic rst_n,
  input logic dp_reset,
  input logic prep_valid,
  input logic prep_ready,
  input logic prep_last
);
  import tb_pkg::note;

  // The write stage of the context store is rebuilt from the prep handshake. Outside reset, ready is low only
  // while a staged beat waits for a load, so every such cycle is a hold of the staged beat.
  bit staged;
  bit staged_last;
  int beat_hold;
  int context_hold;
  int worst_context = 0;
  int worst_beat = 0;
  int worst_last_beat = 0;
  int contexts;
  int held_contexts;
  int held_beats;

  function automatic void close_context();
    contexts++;
    if (context_hold > 0) held_contexts++;
    if (context_hold > worst_context) worst_context = context_hold;
    context_hold = 0;
  endfunction

  function automatic void close_beat();
    if (beat_hold > 0) held_beats++;
    if (beat_hold > worst_beat) worst_beat = beat_hold;
    if (staged_last && beat_hold > worst_last_beat) worst_last_beat = beat_hold;
    if (staged_last) close_context();
  endfunction

  always @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      staged = 0;
      beat_hold = 0;
      context_hold = 0;
    end else begin
      if (staged && !prep_ready) begin
        beat_hold++;
        context_hold++;
      end

      // STAGE WRITTEN OR REPLACED
      if (staged && prep_ready) begin
        close_beat();
        staged = 0;
      end
      if (prep_valid && prep_ready) begin
        staged = 1;
        staged_last = prep_last;
        beat_hold = 0;
      end
    end
  end

  function automatic void report(bit figure);
    if (figure) begin
      $display("FIGURE ctx_write_hold_worst %0d cycles", worst_context);
      $display("FIGURE ctx_write_hold_beat_worst %0d cycles", worst_beat);
    end
    note($sformatf("write holds: %0d contexts, %0d held, %0d beats held, worst %0d cycles per context, %0d per beat",
                   contexts, held_contexts, held_beats, worst_context, worst_beat));
    note($sformatf("write holds: the last beat of a context held at most %0d cycles", worst_last_beat));
  endfunction
endmodule
