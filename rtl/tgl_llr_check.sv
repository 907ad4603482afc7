// List framing, timing contract, cache loads, release and store beats of the LLR unit.
module tgl_llr_check
  import tgl_pkg::*;
#(
    parameter bit LR_EN = 1'b1,
    parameter bit ITER_EN = 1'b1,
    parameter int LD_BEAT_W = LLR_LD_BEAT_W
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic cand_valid,
    input logic cand_first,
    input logic cand_last,
    input re_sb_t cand_sb,
    input logic ld_valid,
    input logic ld_entry,
    input logic [LD_BEAT_W-1:0] ld_beat,
    input logic res_valid,
    input re_sb_t res_sb,
    input logic [PERM_W-1:0] res_perm,
    input logic [MAX_LAYERS-1:0][7:0][LLR_W-1:0] res_llr,
    input logic rel_valid,
    input logic rel_bank,
    input logic [SLOT_W-1:0] rel_slot,
    input logic scale_read,  // sigma^2 and 1/sigma^2 read this cycle
    input logic scale_entry,
    input logic perm_read,  // permutation and error read this cycle
    input logic perm_entry,
    input logic store_valid,
    input re_sb_t store_sb,
    input logic [PERM_W-1:0] store_perm,
    input logic [MAX_K-1:0] store_cand_valid,
    input logic [MAX_K-1:0][LABEL_W-1:0] store_bits,
    input logic [MAX_K-1:0][DELTA_W-1:0] store_delta
);

  localparam int ENTRIES = 2;
  localparam int WINDOW = 24;
  localparam int WINDOW_W = $clog2(WINDOW + 1);
  localparam int BEAT_W = $clog2(LIST_BEATS);
  localparam int LD_BEATS = LR_EN ? LLR_LD_BEATS_LR : 1;
  localparam logic [LLR_LD_BEATS_LR-1:0] LD_NEEDED = LLR_LD_BEATS_LR'((1 << LD_BEATS) - 1);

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

  // COMPLETE LOADS
  // Every beat of an entry is written between two runs that use it, and T only in reduction builds.
  logic [LLR_LD_BEATS_LR-1:0] loaded    [ENTRIES];
  logic                       run_start;

  assign run_start = cand_valid && cand_first && cand_sb.first_of_run;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (checker_reset) begin
        loaded[e] <= '0;
      end else if (run_start && cand_sb.entry == 1'(e)) begin
        loaded[e] <= '0;
      end else if (ld_valid && ld_entry == 1'(e) && ld_beat < LD_BEAT_W'(LD_BEATS)) begin
        loaded[e][ld_beat] <= 1'b1;
      end
    end
  end

  load_before_run :
  assert property (@(posedge clk) disable iff (checker_reset)
    run_start |-> loaded[cand_sb.entry] == LD_NEEDED)
  else $error("tgl_llr: run starts on entry %0d before all its beats were loaded", cand_sb.entry);

  load_beat_range :
  assert property (@(posedge clk) disable iff (checker_reset)
    ld_valid |-> ld_beat < LD_BEAT_W'(LD_BEATS))
  else $error("tgl_llr: load beat %0d out of range", ld_beat);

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

  // STORE BEATS
  logic store_expected;

  assign store_expected = ITER_EN && res_valid && res_sb.pass == PASS_STORE;

  store_per_store_re :
  assert property (@(posedge clk) disable iff (checker_reset) store_valid == store_expected)
  else $error("tgl_llr: store beat without its store RE, or a store RE without its beat");

  store_names_re :
  assert property (@(posedge clk) disable iff (checker_reset)
    store_valid |-> store_sb == res_sb && store_perm == res_perm)
  else $error("tgl_llr: store beat sideband or permutation differs from the RE's result");

  store_erasure_empty :
  assert property (@(posedge clk) disable iff (checker_reset)
    store_valid && store_sb.erasure |-> store_cand_valid == '0)
  else $error("tgl_llr: erased RE stores a candidate");

  // Field rules of a stored list, and its agreement with the RE's LLRs
  logic fields_clean;
  logic best_present;
  logic llr_agrees;

  always_comb begin
    int bits_per_layer;
    bits_per_layer = bits_per_symbol(store_sb.modulation);
    fields_clean = 1'b1;
    best_present = store_cand_valid == '0;
    llr_agrees = 1'b1;
    for (int c = 0; c < MAX_K; c++) begin
      if (!store_cand_valid[c] && (store_bits[c] != '0 || store_delta[c] != '0))
        fields_clean = 1'b0;
      if (store_cand_valid[c] && store_delta[c] == '0) best_present = 1'b1;
      for (int k = 0; k < MAX_LAYERS; k++) begin
        for (int b = 0; b < 8; b++) begin
          if ((LAYER_W'(k) >= store_sb.layers || b >= bits_per_layer) && store_bits[c][8*k+b]) begin
            fields_clean = 1'b0;
          end
        end
      end
    end
    for (int k = 0; k < MAX_LAYERS; k++) begin
      for (int b = 0; b < 8; b++) begin
        logic has_0;
        logic has_1;
        has_0 = 1'b0;
        has_1 = 1'b0;
        for (int c = 0; c < MAX_K; c++) begin
          if (store_cand_valid[c] && store_bits[c][8*k+b]) has_1 = 1'b1;
          if (store_cand_valid[c] && !store_bits[c][8*k+b]) has_0 = 1'b1;
          // A best candidate's bit value can never lose its LLR sign.
          if (store_cand_valid[c] && store_delta[c] == '0) begin
            if (!store_bits[c][8*k+b] && $signed(res_llr[k][b]) < 0) llr_agrees = 1'b0;
            if (store_bits[c][8*k+b] && $signed(res_llr[k][b]) > 0) llr_agrees = 1'b0;
          end
        end
        if (LAYER_W'(k) < store_sb.layers && b < bits_per_layer && !store_sb.erasure) begin
          if (has_0 && !has_1 && res_llr[k][b] != LLR_W'(LLR_CLAMP)) llr_agrees = 1'b0;
          if (has_1 && !has_0 && res_llr[k][b] != -LLR_W'(LLR_CLAMP)) llr_agrees = 1'b0;
          if (!has_0 && !has_1 && res_llr[k][b] != '0) llr_agrees = 1'b0;
        end
      end
    end
  end

  store_fields_clean :
  assert property (@(posedge clk) disable iff (checker_reset) store_valid |-> fields_clean)
  else $error("tgl_llr: store beat has bits or a delta outside its valid candidates and layers");

  store_best_delta :
  assert property (@(posedge clk) disable iff (checker_reset) store_valid |-> best_present)
  else $error("tgl_llr: no valid stored candidate has delta 0");

  store_matches_llr :
  assert property (@(posedge clk) disable iff (checker_reset) store_valid |-> llr_agrees)
  else $error("tgl_llr: stored bits disagree with the RE's LLRs");

endmodule

bind tgl_llr tgl_llr_check #(
    .LR_EN  (LR_EN),
    .ITER_EN(ITER_EN)
) u_llr_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .dp_reset        (ctl.dp_reset),
    .cand_valid      (cand.valid),
    .cand_first      (cand.first),
    .cand_last       (cand.last),
    .cand_sb         (cand.sb),
    .ld_valid        (llr_ld.valid),
    .ld_entry        (llr_ld.entry),
    .ld_beat         (llr_ld.beat),
    .res_valid       (res.valid),
    .res_sb          (res.sb),
    .res_perm        (res.perm),
    .res_llr         (res.llr),
    .rel_valid       (rel.valid),
    .rel_bank        (rel.bank),
    .rel_slot        (rel.slot),
    .scale_read      (tag_valid[NOISE_STAGE-1]),
    .scale_entry     (tag[NOISE_STAGE-1].entry),
    .perm_read       (valid_line[PIPE_DEPTH-2]),
    .perm_entry      (sb_line[PIPE_DEPTH-2].entry),
    .store_valid     (store.valid),
    .store_sb        (store.sb),
    .store_perm      (store.perm),
    .store_cand_valid(store.cand_valid),
    .store_bits      (store.bits),
    .store_delta     (store.delta)
);
