// Timing contract and consumer cache read window of the rotation unit.
module tgl_rot_check
  import tgl_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           dp_reset,
    input logic                           re_valid,
    input re_sb_t                         re_sb,
    input logic                           ld_valid,
    input logic                           ld_entry,
    input logic   [$clog2(ROT_BEATS)-1:0] ld_beat,
    input logic                           ctr_valid,
    input re_sb_t                         ctr_sb,
    input logic   [                  1:0] issue_group,
    input logic                           qrow_read,    // rows of Q read this cycle
    input logic                           qrow_entry,
    input logic                           disp_read,    // displacement read this cycle
    input logic                           disp_entry,
    input logic                           recip_read,   // reciprocals read this cycle
    input logic                           recip_entry
);

  localparam int ENTRIES = 2;
  localparam int BEAT_W = $clog2(ROT_BEATS);
  localparam int WINDOW_W = $clog2(ROT_LAT + 1);
  localparam int GAP_W = $clog2(RE_CYCLES);

  logic checker_reset;
  assign checker_reset = !rst_n || dp_reset;

  // INPUT SPACING
  logic [GAP_W-1:0] gap;

  always_ff @(posedge clk) begin
    if (checker_reset) gap <= '0;
    else if (re_valid) gap <= GAP_W'(RE_CYCLES - 1);
    else if (gap != '0) gap <= gap - 1'b1;
  end

  re_spacing :
  assert property (@(posedge clk) disable iff (checker_reset) re_valid |-> gap == '0)
  else $error("tgl_rot: REs closer than %0d cycles", RE_CYCLES);

  // LATENCY
  logic   [ROT_LAT-1:0] valid_history;
  re_sb_t               sb_history    [ROT_LAT];

  always_ff @(posedge clk) begin
    if (checker_reset) valid_history <= '0;
    else valid_history <= {valid_history[ROT_LAT-2:0], re_valid};
  end

  always_ff @(posedge clk) begin
    sb_history[0] <= re_sb;
    for (int s = 1; s < ROT_LAT; s++) sb_history[s] <= sb_history[s-1];
  end

  centers_on_time :
  assert property (@(posedge clk) disable iff (checker_reset) ctr_valid == valid_history[ROT_LAT-1])
  else $error("tgl_rot: centers valid is not the RE valid of %0d cycles before", ROT_LAT);

  sideband_passed :
  assert property (@(posedge clk) disable iff (checker_reset)
    ctr_valid |-> ctr_sb == sb_history[ROT_LAT-1])
  else $error("tgl_rot: sideband changed on its way through");

  // ISSUE ORDER
  // Rows 15 to 12 go first, so that the top levels are never the last to finish.
  group_order :
  assert property (@(posedge clk) disable iff (checker_reset)
    re_valid |=> qrow_read && issue_group == '1 ##1 qrow_read && issue_group == 2'd2
      ##1 qrow_read && issue_group == 2'd1 ##1 qrow_read && issue_group == '0)
  else $error("tgl_rot: row groups out of order");

  // READ WINDOW
  // An RE at cycle t opens its entry for [t, t + ROT_LAT].
  logic [WINDOW_W-1:0] window[ENTRIES];
  logic [ENTRIES-1:0] open_entry;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (checker_reset) window[e] <= '0;
      else if (re_valid && re_sb.entry == 1'(e)) window[e] <= WINDOW_W'(ROT_LAT);
      else if (window[e] != '0) window[e] <= window[e] - 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      open_entry[e] = window[e] != '0 || (re_valid && re_sb.entry == 1'(e));
    end
  end

  qrow_in_window :
  assert property (@(posedge clk) disable iff (checker_reset) qrow_read |-> open_entry[qrow_entry])
  else $error("tgl_rot: Q row read of entry %0d outside its window", qrow_entry);

  disp_in_window :
  assert property (@(posedge clk) disable iff (checker_reset) disp_read |-> open_entry[disp_entry])
  else $error("tgl_rot: displacement read of entry %0d outside its window", disp_entry);

  recip_in_window :
  assert property (@(posedge clk) disable iff (checker_reset)
    recip_read |-> open_entry[recip_entry])
  else $error("tgl_rot: reciprocal read of entry %0d outside its window", recip_entry);

  load_outside_window :
  assert property (@(posedge clk) disable iff (checker_reset) ld_valid |-> !open_entry[ld_entry])
  else $error("tgl_rot: load of entry %0d while an RE reads it", ld_entry);

  // COMPLETE LOADS
  // Every beat of an entry is written between two runs that use it.
  logic [ROT_BEATS-1:0] loaded[ENTRIES];

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (checker_reset) begin
        loaded[e] <= '0;
      end else if (re_valid && re_sb.first_of_run && re_sb.entry == 1'(e)) begin
        loaded[e] <= '0;
      end else if (ld_valid && ld_entry == 1'(e) && ld_beat < BEAT_W'(ROT_BEATS)) begin
        loaded[e][ld_beat] <= 1'b1;
      end
    end
  end

  load_before_run :
  assert property (@(posedge clk) disable iff (checker_reset)
    re_valid && re_sb.first_of_run |-> loaded[re_sb.entry] == '1)
  else $error("tgl_rot: run starts on entry %0d before all its beats were loaded", re_sb.entry);

  load_beat_range :
  assert property (@(posedge clk) disable iff (checker_reset) ld_valid |-> ld_beat < BEAT_W'(ROT_BEATS))
  else $error("tgl_rot: load beat %0d out of range", ld_beat);

endmodule

bind tgl_rot tgl_rot_check u_rot_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .dp_reset   (ctl.dp_reset),
    .re_valid   (re.valid),
    .re_sb      (re.sb),
    .ld_valid   (rot_ld.valid),
    .ld_entry   (rot_ld.entry),
    .ld_beat    (rot_ld.beat),
    .ctr_valid  (ctr.valid),
    .ctr_sb     (ctr.sb),
    .issue_group(issue_group),
    .qrow_read  (issue_valid),
    .qrow_entry (issue_tag.entry),
    .disp_read  (stage_valid[5]),
    .disp_entry (stage_tag[5].entry),
    .recip_read (stage_valid[6]),
    .recip_entry(stage_tag[6].entry)
);
