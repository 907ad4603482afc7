// K-best tree search in two lanes of sixteen level stages, with the rejoin of their lists.
module tgl_kbest
  import tgl_pkg::*;
  import tgl_kbest_pkg::*;
#(
    parameter int LEVELS = MAX_LEVELS  // stages per lane, the root at level LEVELS - 1
) (
    input logic                 clk,
    input logic                 rst_n,
          tgl_ctl_if.unit       ctl,
          tgl_ctr_if.sink       ctr,
          tgl_kb_ld_if.consumer ld,
          tgl_cand_if.source    cand
);

  localparam int BEAT_W = $clog2(LIST_BEATS);

  if (LEVELS < 1 || LEVELS > MAX_LEVELS) begin : g_levels_error
    $error("tgl_kbest: %0d stages per lane, expected 1 to %0d", LEVELS, MAX_LEVELS);
  end

  logic reset;
  assign reset = !rst_n || ctl.dp_reset;

  logic unused_ctl;
  assign unused_ctl = ^{ctl.flush, ctl.drain_req};

  // LANES
  logic   [LANES-1:0]             list_ready;
  logic   [LANES-1:0]             emit_busy;
  logic   [LANES-1:0][BEAT_W-1:0] emit_beat;
  cand_t                          list_cand  [LANES] [MAX_K];
  re_sb_t                         list_sb    [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    kb_path_t path[LEVELS+1];
    centers_t late[LEVELS+1];
    re_sb_t   sb  [LEVELS+1];

    assign path[0] = '0;
    assign late[0] = '0;
    assign sb[0]   = ctr.sb;

    for (genvar s = 0; s < LEVELS; s++) begin : g_stage
      localparam int LEVEL = LEVELS - 1 - s;
      localparam int BELOW = (LEVEL > 0) ? LEVEL - 1 : 0;
      kb_bounds_t below_data;

      assign below_data.zmin = ld.data[BELOW].zmin;
      assign below_data.zmax = ld.data[BELOW].zmax;

      tgl_kbest_stage #(
          .LEVEL(LEVEL),
          .ROOT (s == 0)
      ) u_stage (
          .clk            (clk),
          .rst_n          (rst_n),
          .dp_reset       (ctl.dp_reset),
          .in_center_valid(ctr.valid && ctr.sb.lane == lane[0]),
          .in_center      (ctr.center),
          .in_path        (path[s]),
          .in_late        (late[s]),
          .in_sb          (sb[s]),
          .ld_valid       (ld.valid[LEVEL]),
          .ld_entry       (ld.entry[LEVEL]),
          .ld_data        (ld.data[LEVEL]),
          .below_valid    ((LEVEL > 0) && ld.valid[BELOW]),
          .below_entry    (ld.entry[BELOW]),
          .below_data     (below_data),
          .out_path       (path[s+1]),
          .out_late       (late[s+1]),
          .out_sb         (sb[s+1])
      );
    end

    // LIST COLLECTION
    kb_path_t                  last_path;
    logic                      collect_busy;
    logic     [SLOT_IDX_W-1:0] collect_slot;
    cand_t                     collected    [MAX_K-1];
    re_sb_t                    collected_sb;
    cand_t                     incoming;

    assign last_path = path[LEVELS];

    logic unused_path;
    assign unused_path = ^{last_path.c_own, last_path.c_next, last_path.first_valid, last_path.first_z,
                           last_path.first_offset, late[LEVELS]};

    always_comb begin
      incoming = '0;
      if (last_path.valid) begin
        incoming.valid = 1'b1;
        incoming.metric = last_path.metric;
        incoming.z = last_path.z;
      end
    end

    always_ff @(posedge clk) begin
      if (reset) begin
        collect_busy <= 1'b0;
        collect_slot <= '0;
        list_ready[lane] <= 1'b0;
      end else begin
        list_ready[lane] <= collect_busy && collect_slot == SLOT_IDX_W'(MAX_K - 1);
        if (last_path.start) begin
          collect_busy <= 1'b1;
          collect_slot <= SLOT_IDX_W'(1);
        end else if (collect_busy) begin
          collect_busy <= collect_slot != SLOT_IDX_W'(MAX_K - 1);
          collect_slot <= collect_slot + 1'b1;
        end
      end
    end

    // The finished list moves to its own buffer because the next RE of this lane starts
    // arriving in the cycle after.
    always_ff @(posedge clk) begin
      if (last_path.start) begin
        collected[0] <= incoming;
        collected_sb <= sb[LEVELS];
      end else if (collect_busy && collect_slot != SLOT_IDX_W'(MAX_K - 1)) begin
        collected[collect_slot] <= incoming;
      end
      if (collect_busy && collect_slot == SLOT_IDX_W'(MAX_K - 1)) begin
        for (int i = 0; i < MAX_K - 1; i++) list_cand[lane][i] <= collected[i];
        list_cand[lane][MAX_K-1] <= incoming;
        list_sb[lane] <= collected_sb;
      end
    end

    // EMISSION STATE
    always_ff @(posedge clk) begin
      if (reset) begin
        emit_busy[lane] <= 1'b0;
        emit_beat[lane] <= '0;
      end else if (list_ready[lane]) begin
        emit_busy[lane] <= 1'b1;
        emit_beat[lane] <= BEAT_W'(1);
      end else if (emit_busy[lane]) begin
        emit_busy[lane] <= emit_beat[lane] != BEAT_W'(LIST_BEATS - 1);
        emit_beat[lane] <= emit_beat[lane] + 1'b1;
      end
    end
  end

  // REJOIN
  // Lanes take REs at least four cycles apart and have equal latency, so at most one lane
  // emits in any cycle.
  logic              emit;
  logic              emit_lane;
  logic [BEAT_W-1:0] beat;

  always_comb begin
    emit = 1'b0;
    emit_lane = 1'b0;
    beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!emit && (list_ready[lane] || emit_busy[lane])) begin
        emit = 1'b1;
        emit_lane = lane[0];
        beat = list_ready[lane] ? '0 : emit_beat[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    cand.valid <= emit;
    cand.first <= emit && beat == '0;
    cand.last <= emit && beat == BEAT_W'(LIST_BEATS - 1);
    cand.sb <= list_sb[emit_lane];
    for (int i = 0; i < CAND_PER_BEAT; i++) begin
      cand.cand[i] <= list_cand[emit_lane][CAND_PER_BEAT*beat+i];
    end
    if (reset) begin
      cand.valid <= 1'b0;
      cand.first <= 1'b0;
      cand.last  <= 1'b0;
    end
  end

endmodule
