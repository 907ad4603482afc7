// Ownership, load schedule and port checks of the context store, bound into every instance.
module tgl_ctx_check
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_BANKS  = tgl_pkg::NUM_BANKS,
    parameter int NUM_PRB    = tgl_pkg::NUM_PRB,
    // verilator lint_on VARHIDDEN
    parameter int LR_EN      = 0,
    parameter int LLR_BEAT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    // CONTEXT STATE
    input ctx_state_e              state[NUM_BANKS][NUM_PRB],
    input logic       [SLOT_W-1:0] owner[NUM_BANKS][NUM_PRB],

    // CLAIM AND RELEASE
    input logic              claim,
    input logic              claim_bank,
    input logic [ PRB_W-1:0] claim_prb,
    input logic              claim_free,
    input logic              release_valid,
    input logic              release_bank,
    input logic [SLOT_W-1:0] release_slot,

    // TRIGGER
    input logic       trigger,
    input logic       trigger_entry,
    input ctx_state_e query_state,

    // LOADS
    input logic                  rot_valid,
    input logic                  rot_entry,
    input logic [           4:0] rot_beat,
    input logic [MAX_LEVELS-1:0] kb_valid,
    input logic [MAX_LEVELS-1:0] kb_entry,
    input logic                  llr_valid,
    input logic                  llr_entry,
    input logic [LLR_BEAT_W-1:0] llr_beat,

    // PREP
    input logic                     prep_valid,
    input logic                     prep_ready,
    input logic                     prep_last,
    input prep_kind_e               prep_kind,
    input logic        [       3:0] prep_index,
    input mat_hdr_t                 prep_hdr,
    input logic        [PREP_W-1:0] prep_data,
    input logic                     ready_set,
    input lll_status_t              ready_status,
    input lll_status_t              prep_status,

    // MEMORY PORTS
    input logic [1:0] rot_busy,
    input logic       rot_we,
    input logic       rot_wbank,
    input logic [3:0] tree_read,
    input logic       tree_we,
    input logic [1:0] tree_group,
    input logic       llr_read,
    input logic       llr_we,
    input logic [1:0] xform_busy,
    input logic       xform_we,
    input logic       xform_wbank,
    input logic       tinv_we,
    input logic       tinv_read,    // readback

    // READBACK
    input logic        rb_req,
    input logic [31:0] rb_addr,
    input logic        rb_ack
);

  localparam int ROT_OFF = LOAD_SLACK;
  localparam int LLR_OFF = LLR_START + LOAD_SLACK;
  localparam int READY_BUDGET = 64;
  localparam int READBACK_BUDGET = 64;
  localparam int PREP_BEATS = LR_EN != 0 ? PREP_BEATS_LR : PREP_BEATS_QR;
  localparam int LLR_BEATS = LR_EN != 0 ? LLR_LD_BEATS_LR : 1;
  localparam int LAST_OFF = LLR_OFF + LLR_BEATS - 1;

  function automatic int tree_off(input int level);
    return stage_start(MAX_LEVELS - 1 - level) + LOAD_SLACK;
  endfunction

  logic reset;
  logic was_reset;

  assign reset = !rst_n || dp_reset;

  always_ff @(posedge clk) was_reset <= reset;

  // PREVIOUS CYCLE
  logic                     claim_q;
  logic                     claim_bank_q;
  logic        [ PRB_W-1:0] claim_prb_q;
  logic                     release_valid_q;
  logic                     release_bank_q;
  logic        [SLOT_W-1:0] release_slot_q;
  logic                     prep_valid_q;
  logic                     prep_ready_q;
  logic                     prep_last_q;
  prep_kind_e               prep_kind_q;
  logic        [       3:0] prep_index_q;
  mat_hdr_t                 prep_hdr_q;
  logic        [PREP_W-1:0] prep_data_q;
  lll_status_t              prep_status_q;
  logic                     rb_req_q;
  logic                     rb_ack_q;
  logic        [      31:0] rb_addr_q;

  always_ff @(posedge clk) begin
    claim_q         <= claim;
    claim_bank_q    <= claim_bank;
    claim_prb_q     <= claim_prb;
    release_valid_q <= release_valid;
    release_bank_q  <= release_bank;
    release_slot_q  <= release_slot;
    prep_valid_q    <= prep_valid;
    prep_ready_q    <= prep_ready;
    prep_last_q     <= prep_last;
    prep_kind_q     <= prep_kind;
    prep_index_q    <= prep_index;
    prep_hdr_q      <= prep_hdr;
    prep_data_q     <= prep_data;
    prep_status_q   <= prep_status;
    rb_req_q        <= rb_req;
    rb_ack_q        <= rb_ack;
    rb_addr_q       <= rb_addr;
  end

  // OWNERSHIP
  assert property (@(posedge clk) disable iff (reset) claim |-> claim_free)
  else $error("claim of a context that is not FREE");

  assert property (@(posedge clk) disable iff (reset) trigger |-> query_state == CTX_READY)
  else $error("trigger for a context that is not READY");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar prb = 0; prb < NUM_PRB; prb++) begin : g_prb
      ctx_state_e              now;
      ctx_state_e              prev;
      logic       [SLOT_W-1:0] owner_now;
      logic       [SLOT_W-1:0] owner_prev;
      logic                    claimed;
      logic                    released;

      assign now = state[bank][prb];
      assign owner_now = owner[bank][prb];
      assign claimed = claim_q && claim_bank_q == 1'(bank) && claim_prb_q == PRB_W'(prb);
      assign released = release_valid_q && release_bank_q == 1'(bank) &&
          release_slot_q == owner_prev;

      always_ff @(posedge clk) begin
        prev <= now;
        owner_prev <= owner_now;
      end

      assert property (@(posedge clk) disable iff (reset || was_reset)
          now == CTX_READY && prev != CTX_READY |-> prev == CTX_BUSY)
      else $error("context (%0d, %0d) READY but not from BUSY", bank, prb);

      assert property (@(posedge clk) disable iff (reset || was_reset)
          now == CTX_BUSY && prev != CTX_BUSY |-> prev == CTX_FREE && claimed)
      else $error("context (%0d, %0d) BUSY without a claim", bank, prb);

      assert property (@(posedge clk) disable iff (reset || was_reset)
          now == CTX_FREE && prev != CTX_FREE |-> released)
      else $error("context (%0d, %0d) freed without a release by its owner", bank, prb);

      assert property (@(posedge clk) disable iff (reset || was_reset)
          now != CTX_FREE && prev != CTX_FREE |-> owner_now == owner_prev)
      else $error("owner of context (%0d, %0d) changed while it is held", bank, prb);

      assert property (@(posedge clk) disable iff (reset) now != 2'd3)
      else $error("context (%0d, %0d) in an unknown state", bank, prb);
    end
  end

  // TRIGGER SPACING
  assert property (@(posedge clk) disable iff (reset) trigger |=> !trigger [* RUN_CYCLES - 1])
  else $error("triggers closer than %0d cycles", RUN_CYCLES);

  // LOAD SCHEDULE
  // Bit k of a history holds the trigger of k + 1 cycles ago.
  logic [LAST_OFF-1:0] trigger_history;
  logic [LAST_OFF-1:0] entry_history;

  always_ff @(posedge clk) begin
    if (reset) trigger_history <= '0;
    else trigger_history <= {trigger_history[LAST_OFF-2:0], trigger};
    entry_history <= {entry_history[LAST_OFF-2:0], trigger_entry};
  end

  // Every load ends before the first RE of the run it serves can reach its consumer.
  if (ROT_OFF + ROT_BEATS - 1 >= LOAD_LEAD) begin : g_rot_late
    $error("rotation load ends %0d cycles after its trigger", ROT_OFF + ROT_BEATS - 1);
  end

  if (LAST_OFF >= LLR_START + LOAD_LEAD) begin : g_llr_late
    $error("llr load ends %0d cycles after its trigger", LAST_OFF);
  end

  for (genvar beat = 0; beat < ROT_BEATS; beat++) begin : g_rot
    assert property (@(posedge clk) disable iff (reset)
        trigger_history[ROT_OFF+beat-1] |-> rot_valid && rot_beat == 5'(beat) &&
        rot_entry == entry_history[ROT_OFF+beat-1])
    else $error("rotation beat %0d not loaded on schedule", beat);

    assert property (@(posedge clk) disable iff (reset)
        rot_valid && rot_beat == 5'(beat) |-> trigger_history[ROT_OFF+beat-1])
    else $error("rotation beat %0d loaded without a trigger", beat);
  end

  assert property (@(posedge clk) disable iff (reset) rot_valid |-> rot_beat < 5'(ROT_BEATS))
  else $error("rotation beat out of range");

  for (genvar level = 0; level < MAX_LEVELS; level++) begin : g_level
    assert property (@(posedge clk) disable iff (reset) trigger_history[tree_off(
        level
    )-1] |-> kb_valid[level] && kb_entry[level] == entry_history[tree_off(
        level
    )-1])
    else $error("level %0d not loaded on schedule", level);

    assert property (@(posedge clk) disable iff (reset)
        kb_valid[level] |-> trigger_history[tree_off(
        level
    )-1])
    else $error("level %0d loaded without a trigger", level);
  end

  for (genvar beat = 0; beat < LLR_BEATS; beat++) begin : g_llr
    assert property (@(posedge clk) disable iff (reset)
        trigger_history[LLR_OFF+beat-1] |-> llr_valid && llr_beat == LLR_BEAT_W'(beat) &&
        llr_entry == entry_history[LLR_OFF+beat-1])
    else $error("llr beat %0d not loaded on schedule", beat);

    assert property (@(posedge clk) disable iff (reset)
        llr_valid && llr_beat == LLR_BEAT_W'(beat) |-> trigger_history[LLR_OFF+beat-1])
    else $error("llr beat %0d loaded without a trigger", beat);
  end

  assert property (@(posedge clk) disable iff (reset) llr_valid |-> int'(llr_beat) < LLR_BEATS)
  else $error("llr beat %0d out of range", llr_beat);

  // MEMORY PORTS
  assert property (@(posedge clk) disable iff (reset) !(rot_we && rot_busy[rot_wbank]))
  else $error("rotation write collides with a scheduled read");

  assert property (@(posedge clk) disable iff (reset) !(tree_we && tree_read[tree_group]))
  else $error("tree write collides with a scheduled read");

  assert property (@(posedge clk) disable iff (reset) !(llr_read && llr_we))
  else $error("llr write collides with a scheduled read");

  assert property (@(posedge clk) disable iff (reset) !(xform_we && xform_busy[xform_wbank]))
  else $error("transform write collides with a scheduled read");

  assert property (@(posedge clk) disable iff (reset)
      LR_EN == 0 |-> xform_busy == '0 && !xform_we && !tinv_we)
  else $error("transform or inverse memory used without the reduction");

  assert property (@(posedge clk) disable iff (reset) !(xform_we && tinv_we))
  else $error("T and Tinv written in one cycle");

  assert property (@(posedge clk) disable iff (reset) !(tinv_we && tinv_read))
  else $error("Tinv readback collides with a write");

  // PREP STREAM
  logic [5:0] prep_beat;

  always_ff @(posedge clk) begin
    if (reset) prep_beat <= '0;
    else if (prep_valid && prep_ready) prep_beat <= prep_last ? '0 : prep_beat + 6'd1;
  end

  assert property (@(posedge clk) disable iff (reset || was_reset)
      prep_valid_q && !prep_ready_q |-> prep_valid && prep_kind == prep_kind_q &&
      prep_index == prep_index_q && prep_last == prep_last_q && prep_hdr == prep_hdr_q &&
      prep_data == prep_data_q)
  else $error("prep beat changed while stalled");

  assert property (@(posedge clk) disable iff (reset || was_reset)
      prep_valid && prep_beat != '0 && prep_valid_q |-> prep_hdr == prep_hdr_q)
  else $error("prep header changed within a context");

  // Beat order: TINV 0-7, T 0-7 and BOUNDS with the reduction, then DIAG 0-1, RCOL 0-15, QROW 0-15.
  localparam int QR_FIRST = LR_EN != 0 ? PREP_BEATS_LR - PREP_BEATS_QR : 0;
  localparam int RCOL_FIRST = QR_FIRST + 2;
  localparam int QROW_FIRST = RCOL_FIRST + MAX_LEVELS;

  prep_kind_e expect_kind;
  logic [3:0] expect_index;

  always_comb begin
    if (int'(prep_beat) < PREP_T_BEATS && QR_FIRST != 0) begin
      expect_kind  = PREP_TINV;
      expect_index = 4'(prep_beat);
    end else if (int'(prep_beat) < 2 * PREP_T_BEATS && QR_FIRST != 0) begin
      expect_kind  = PREP_T;
      expect_index = 4'(int'(prep_beat) - PREP_T_BEATS);
    end else if (int'(prep_beat) < QR_FIRST) begin
      expect_kind  = PREP_BOUNDS;
      expect_index = '0;
    end else if (int'(prep_beat) < RCOL_FIRST) begin
      expect_kind  = PREP_DIAG;
      expect_index = 4'(int'(prep_beat) - QR_FIRST);
    end else if (int'(prep_beat) < QROW_FIRST) begin
      expect_kind  = PREP_RCOL;
      expect_index = 4'(int'(prep_beat) - RCOL_FIRST);
    end else begin
      expect_kind  = PREP_QROW;
      expect_index = 4'(int'(prep_beat) - QROW_FIRST);
    end
  end

  assert property (@(posedge clk) disable iff (reset)
      prep_valid |-> prep_kind == expect_kind && prep_index == expect_index &&
      prep_last == (int'(prep_beat) == PREP_BEATS - 1))
  else $error("prep beat %0d out of order (kind %0d index %0d)", prep_beat, prep_kind, prep_index);

  assert property (@(posedge clk) disable iff (reset || was_reset)
      prep_valid && prep_beat != '0 && prep_valid_q |-> prep_status == prep_status_q)
  else $error("prep status changed within a context");

  // BOUNDS
  function automatic logic bounds_ok(input logic [PREP_W-1:0] data);
    logic signed [Z_W-1:0] low;
    logic signed [Z_W-1:0] high;
    for (int level = 0; level < MAX_LEVELS; level++) begin
      low  = data[Z_W*level+:Z_W];
      high = data[MAX_LEVELS*Z_W+Z_W*level+:Z_W];
      if (low < -Z_W'(Z_MAX) || high < -Z_W'(Z_MAX) || low > high) return 1'b0;
    end
    return data[PREP_W-1:2*MAX_LEVELS*Z_W] == '0;
  endfunction

  assert property (@(posedge clk) disable iff (reset)
      prep_valid && prep_kind == PREP_BOUNDS |-> bounds_ok(
      prep_data
  ))
  else $error("bounds outside [-127, 127] or crossed");

  // READY
  // READY follows the last beat of its context, and no context is left unwritten behind it.
  logic pending;

  always_ff @(posedge clk) begin
    if (reset) pending <= 1'b0;
    else if (prep_valid && prep_ready && prep_last) pending <= 1'b1;
    else if (ready_set) pending <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (reset) ready_set |-> pending)
  else $error("context written before its last beat");

  assert property (@(posedge clk) disable iff (reset)
      prep_valid && prep_ready && prep_last |-> !pending || ready_set)
  else $error("last beat of a context taken while the one before is not written");

  assert property (@(posedge clk) disable iff (reset)
      ready_set |-> LR_EN != 0 || ready_status == '0)
  else $error("reduction status without the reduction");

  assert property (@(posedge clk) disable iff (reset)
      prep_valid && prep_ready && prep_last |-> ##[0:READY_BUDGET] ready_set)
  else $error("context not written within %0d cycles of its last beat", READY_BUDGET);

  // WRITE HOLD
  // A beat waits in the write stage only for a load read of its own memory. Loads read the
  // rotation and transform banks in turn and the levels of a tree group at least six cycles apart,
  // so one wait is a single cycle. Nothing but readback reads Tinv, so TINV beats never wait. The
  // last beat also waits for the llr read, after which a rotation load can be back on its bank, so
  // it may wait three cycles.
  localparam int XFORM_HOLD_BEATS = LR_EN != 0 ? PREP_T_BEATS : 0;
  localparam int TREE_HOLD_BEATS = MAX_LEVELS / 4;
  localparam int LAST_HOLD = 3;
  localparam int HOLD_BOUND = XFORM_HOLD_BEATS + ROT_BEATS + TREE_HOLD_BEATS + LAST_HOLD - 1;
  localparam int HOLD_W = $clog2(HOLD_BOUND + 2);
  localparam int HOLD_BUDGET = LR_EN != 0 ? 32 : 24;  // share of the preparation chain

  if (HOLD_BOUND > HOLD_BUDGET) begin : g_hold_budget
    $error(
        "write holds of %0d cycles exceed the %0d of the preparation chain", HOLD_BOUND, HOLD_BUDGET
    );
  end

  logic              stage_valid;
  logic              stage_stall;
  logic [       1:0] stage_limit;  // hold cycles allowed for the staged beat
  logic [       1:0] stage_held;
  logic [HOLD_W-1:0] context_held;
  logic [       1:0] beat_limit;

  // The stage is rebuilt from the handshake, because ready is low only while a staged beat waits.
  assign stage_stall = stage_valid && !prep_ready;

  always_comb begin
    if (prep_last) begin
      beat_limit = 2'(LAST_HOLD);
    end else begin
      case (prep_kind)
        PREP_DIAG, PREP_QROW: beat_limit = 2'd1;
        PREP_T: beat_limit = 2'(LR_EN != 0);
        PREP_RCOL: beat_limit = 2'(prep_index[1:0] == 2'd3);
        default: beat_limit = 2'd0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      stage_valid  <= 1'b0;
      stage_held   <= '0;
      context_held <= '0;
    end else begin
      stage_valid <= prep_valid && prep_ready || stage_stall;
      if (prep_valid && prep_ready) stage_held <= '0;
      else if (stage_stall) stage_held <= stage_held + 2'd1;
      if (ready_set) context_held <= '0;
      else if (stage_stall) context_held <= context_held + HOLD_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (prep_valid && prep_ready) stage_limit <= beat_limit;
  end

  assert property (@(posedge clk) disable iff (reset) stage_stall |-> stage_held < stage_limit)
  else $error("prep beat held longer than its %0d cycles", $sampled(stage_limit));

  assert property (@(posedge clk) disable iff (reset)
      stage_stall |-> int'(context_held) < HOLD_BOUND)
  else $error("context held back more than %0d cycles by loads", HOLD_BOUND);

  // READBACK
  assert property (@(posedge clk) disable iff (reset) rb_ack |-> rb_req)
  else $error("readback ack without a request");

  assert property (@(posedge clk) disable iff (reset || was_reset)
      rb_req_q && !rb_ack_q |-> rb_req && rb_addr == rb_addr_q)
  else $error("readback request dropped or changed before its ack");

  assert property (@(posedge clk) disable iff (reset || was_reset)
      rb_req && (!rb_req_q || rb_ack_q) |-> ##[0:READBACK_BUDGET] rb_ack)
  else $error("readback not answered within %0d cycles", READBACK_BUDGET);

  // COVERAGE
  cover property (@(posedge clk) claim);
  cover property (@(posedge clk) release_valid);
  cover property (@(posedge clk) trigger ##RUN_CYCLES trigger);
  cover property (@(posedge clk) prep_valid && !prep_ready);
  cover property (@(posedge clk) rb_req && rot_busy != '0);
  cover property (@(posedge clk) rb_ack);

endmodule

bind tgl_ctx tgl_ctx_check #(
    .NUM_BANKS (NUM_BANKS),
    .NUM_PRB   (NUM_PRB),
    .LR_EN     (LR_EN),
    .LLR_BEAT_W(LLR_BEAT_W)
) u_ctx_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .dp_reset     (ctl.dp_reset),
    .state        (u_state.state_q),
    .owner        (u_state.owner_q),
    .claim        (ch.claim),
    .claim_bank   (ch.bank),
    .claim_prb    (ch.prb),
    .claim_free   (ch.is_free),
    .release_valid(rel.valid),
    .release_bank (rel.bank),
    .release_slot (rel.slot),
    .trigger      (re.trigger),
    .trigger_entry(re.entry),
    .query_state  (re.state),
    .rot_valid    (rot_ld.valid),
    .rot_entry    (rot_ld.entry),
    .rot_beat     (rot_ld.beat),
    .kb_valid     (kb_ld.valid),
    .kb_entry     (kb_ld.entry),
    .llr_valid    (llr_ld.valid),
    .llr_entry    (llr_ld.entry),
    .llr_beat     (llr_ld.beat),
    .prep_valid   (prep.valid),
    .prep_ready   (prep.ready),
    .prep_last    (prep.last),
    .prep_kind    (prep.kind),
    .prep_index   (prep.index),
    .prep_hdr     (prep.hdr),
    .prep_data    (prep.data),
    .ready_set    (ready_set),
    .ready_status (ready_status),
    .prep_status  (prep.status),
    .rot_busy     (rot_busy),
    .rot_we       (rot_we),
    .rot_wbank    (rot_waddr[0]),
    .tree_read    (tree_read),
    .tree_we      (tree_we),
    .tree_group   (tree_wgroup),
    .llr_read     (llr_read),
    .llr_we       (llr_we),
    .xform_busy   (xform_busy),
    .xform_we     (xform_we),
    .xform_wbank  (xform_waddr[0]),
    .tinv_we      (tinv_we),
    .tinv_read    (rb_tinv_read),
    .rb_req       (rb.req),
    .rb_addr      (rb.addr),
    .rb_ack       (rb.ack)
);
