// List framing, timing contract, cache read window and release of the LLR unit.
module tgl_llr_check
  import tgl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                dp_reset,
    input logic                cand_valid,
    input logic                cand_first,
    input logic                cand_last,
    input re_sb_t              cand_sb,
    input logic                ld_valid,
    input logic                ld_entry,
    input logic                res_valid,
    input re_sb_t              res_sb,
    input logic                rel_valid,
    input logic                rel_bank,
    input logic   [SLOT_W-1:0] rel_slot,
    input logic                scale_read,   // sigma^2 and 1/sigma^2 read this cycle
    input logic                scale_entry,
    input logic                perm_read,    // permutation and error read this cycle
    input logic                perm_entry
);

  localparam int ENTRIES = 2;
  localparam int WINDOW = 24;
  localparam int WINDOW_W = $clog2(WINDOW + 1);
  localparam int BEAT_W = $clog2(LIST_BEATS);

  logic checker_reset;
  assign checker_reset = !rst_n || dp_reset;

  // LIST FRAMING
  logic [BEAT_W-1:0] next_beat;

  always_ff @(posedge clk) begin
    if (checker_reset) next_beat <= '0;
    else if (cand_valid) next_beat <= cand_first ? BEAT_W'(1) : next_beat + 1'b1;
  end

  first_starts_list :
  assert property (@(posedge clk) disable iff (checker_reset)
    cand_valid |-> cand_first == (next_beat == '0))
  else $error("tgl_llr: first flag off the list start");

  beats_back_to_back :
  assert property (@(posedge clk) disable iff (checker_reset) next_beat != '0 |-> cand_valid)
  else $error("tgl_llr: gap inside a candidate list");

  last_ends_list :
  assert property (@(posedge clk) disable iff (checker_reset)
    cand_valid |-> cand_last == (next_beat == BEAT_W'(LIST_BEATS - 1)))
  else $error("tgl_llr: last flag not on beat %0d of the list", LIST_BEATS - 1);

  sideband_per_list :
  assert property (@(posedge clk) disable iff (checker_reset)
    cand_valid && !cand_first |-> cand_sb == $past(
      cand_sb
  ))
  else $error("tgl_llr: sideband changes inside a list");

  // LATENCY
  logic   [LLR_LAT-1:0] first_history;
  re_sb_t               sb_history    [LLR_LAT];
  re_sb_t               sent_sb;
  re_sb_t               result_sb;

  always_ff @(posedge clk) begin
    if (checker_reset) first_history <= '0;
    else first_history <= {first_history[LLR_LAT-2:0], cand_valid && cand_first};
  end

  always_ff @(posedge clk) begin
    sb_history[0] <= cand_sb;
    for (int s = 1; s < LLR_LAT; s++) sb_history[s] <= sb_history[s-1];
  end

  always_comb begin
    sent_sb         = sb_history[LLR_LAT-1];
    sent_sb.error   = 1'b0;
    result_sb       = res_sb;
    result_sb.error = 1'b0;
  end

  result_on_time :
  assert property (@(posedge clk) disable iff (checker_reset) res_valid == first_history[LLR_LAT-1])
  else $error("tgl_llr: result valid is not the list start of %0d cycles before", LLR_LAT);

  // The context's error flag can only add to the RE's own.
  sideband_passed :
  assert property (@(posedge clk) disable iff (checker_reset)
    res_valid |-> result_sb == sent_sb && (sb_history[LLR_LAT-1].error -> res_sb.error))
  else $error("tgl_llr: sideband changed on its way through");

  // READ WINDOW
  // A list whose first beat is at cycle u opens its entry for [u, u + 24].
  logic [WINDOW_W-1:0] window[ENTRIES];
  logic [ENTRIES-1:0] open_entry;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (checker_reset) window[e] <= '0;
      else if (cand_valid && cand_first && cand_sb.entry == 1'(e)) window[e] <= WINDOW_W'(WINDOW);
      else if (window[e] != '0) window[e] <= window[e] - 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      open_entry[e] = window[e] != '0 || (cand_valid && cand_first && cand_sb.entry == 1'(e));
    end
  end

  scale_in_window :
  assert property (@(posedge clk) disable iff (checker_reset)
    scale_read |-> open_entry[scale_entry])
  else $error("tgl_llr: noise read of entry %0d outside its window", scale_entry);

  perm_in_window :
  assert property (@(posedge clk) disable iff (checker_reset) perm_read |-> open_entry[perm_entry])
  else $error("tgl_llr: permutation read of entry %0d outside its window", perm_entry);

  load_outside_window :
  assert property (@(posedge clk) disable iff (checker_reset) ld_valid |-> !open_entry[ld_entry])
  else $error("tgl_llr: load of entry %0d while an RE reads it", ld_entry);

  // RELEASE
  release_on_last :
  assert property (@(posedge clk) disable iff (checker_reset)
    rel_valid == (res_valid && res_sb.last_of_job))
  else $error("tgl_llr: release does not match the job's last RE");

  release_names_job :
  assert property (@(posedge clk) disable iff (checker_reset)
    rel_valid |-> rel_bank == res_sb.bank && rel_slot == res_sb.slot)
  else $error("tgl_llr: release names another job");

  // A slot is armed by its REs and disarmed by its release, so a second release of one job fails.
  logic [JOB_DEPTH-1:0] armed[NUM_BANKS];

  always_ff @(posedge clk) begin
    if (checker_reset) begin
      for (int b = 0; b < NUM_BANKS; b++) armed[b] <= '0;
    end else begin
      if (rel_valid) armed[rel_bank][rel_slot] <= 1'b0;
      if (cand_valid && cand_first) armed[cand_sb.bank][cand_sb.slot] <= 1'b1;
    end
  end

  release_once :
  assert property (@(posedge clk) disable iff (checker_reset) rel_valid |-> armed[rel_bank][rel_slot])
  else $error("tgl_llr: second release of bank %0d slot %0d", rel_bank, rel_slot);

endmodule

bind tgl_llr tgl_llr_check u_llr_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .dp_reset   (ctl.dp_reset),
    .cand_valid (cand.valid),
    .cand_first (cand.first),
    .cand_last  (cand.last),
    .cand_sb    (cand.sb),
    .ld_valid   (llr_ld.valid),
    .ld_entry   (llr_ld.entry),
    .res_valid  (res.valid),
    .res_sb     (res.sb),
    .rel_valid  (rel.valid),
    .rel_bank   (rel.bank),
    .rel_slot   (rel.slot),
    .scale_read (tag_valid[2]),
    .scale_entry(tag[2].entry),
    .perm_read  (valid_line[PIPE_DEPTH-2]),
    .perm_entry (sb_line[PIPE_DEPTH-2].entry)
);
