// Ownership, load schedule and port checks of the context store, bound into every instance.
module tgl_ctx_check
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_BANKS = tgl_pkg::NUM_BANKS,
    parameter int NUM_PRB   = tgl_pkg::NUM_PRB,
    // verilator lint_on VARHIDDEN
    parameter int LR_EN     = 0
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
    input logic [           3:0] rot_beat,
    input logic [MAX_LEVELS-1:0] kb_valid,
    input logic [MAX_LEVELS-1:0] kb_entry,
    input logic                  llr_valid,
    input logic                  llr_entry,

    // PREP
    input logic                    prep_valid,
    input logic                    prep_ready,
    input logic                    prep_last,
    input prep_kind_e              prep_kind,
    input logic       [       3:0] prep_index,
    input mat_hdr_t                prep_hdr,
    input logic       [PREP_W-1:0] prep_data,
    input logic                    ready_set,

    // MEMORY PORTS
    input logic       rot_read,
    input logic       rot_we,
    input logic [3:0] tree_read,
    input logic       tree_we,
    input logic [1:0] tree_group,
    input logic       llr_read,
    input logic       llr_we,

    // READBACK
    input logic        rb_req,
    input logic [31:0] rb_addr,
    input logic        rb_ack
);

  localparam int ROT_OFF = LOAD_SLACK;
  localparam int LLR_OFF = LLR_START + LOAD_SLACK;
  localparam int READY_BUDGET = 64;
  localparam int READBACK_BUDGET = 64;
  localparam int PREP_BEATS = 1 + 2 * MAX_LAYERS;

  function automatic int tree_off(input int level);
    return stage_start(MAX_LEVELS - 1 - level) + LOAD_SLACK;
  endfunction

  logic reset;
  logic was_reset;

  assign reset = !rst_n || dp_reset;

  always_ff @(posedge clk) was_reset <= reset;

  // PREVIOUS CYCLE
  logic                    claim_q;
  logic                    claim_bank_q;
  logic       [ PRB_W-1:0] claim_prb_q;
  logic                    release_valid_q;
  logic                    release_bank_q;
  logic       [SLOT_W-1:0] release_slot_q;
  logic                    prep_valid_q;
  logic                    prep_ready_q;
  logic                    prep_last_q;
  prep_kind_e              prep_kind_q;
  logic       [       3:0] prep_index_q;
  mat_hdr_t                prep_hdr_q;
  logic       [PREP_W-1:0] prep_data_q;
  logic                    rb_req_q;
  logic                    rb_ack_q;
  logic       [      31:0] rb_addr_q;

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
  logic [LLR_OFF-1:0] trigger_history;
  logic [LLR_OFF-1:0] entry_history;

  always_ff @(posedge clk) begin
    if (reset) trigger_history <= '0;
    else trigger_history <= {trigger_history[LLR_OFF-2:0], trigger};
    entry_history <= {entry_history[LLR_OFF-2:0], trigger_entry};
  end

  for (genvar beat = 0; beat < ROT_BEATS; beat++) begin : g_rot
    assert property (@(posedge clk) disable iff (reset)
        trigger_history[ROT_OFF+beat-1] |-> rot_valid && rot_beat == 4'(beat) &&
        rot_entry == entry_history[ROT_OFF+beat-1])
    else $error("rotation beat %0d not loaded on schedule", beat);

    assert property (@(posedge clk) disable iff (reset)
        rot_valid && rot_beat == 4'(beat) |-> trigger_history[ROT_OFF+beat-1])
    else $error("rotation beat %0d loaded without a trigger", beat);
  end

  assert property (@(posedge clk) disable iff (reset) rot_valid |-> rot_beat < 4'(ROT_BEATS))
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

  assert property (@(posedge clk) disable iff (reset)
      trigger_history[LLR_OFF-1] |-> llr_valid && llr_entry == entry_history[LLR_OFF-1])
  else $error("llr record not loaded on schedule");

  assert property (@(posedge clk) disable iff (reset) llr_valid |-> trigger_history[LLR_OFF-1])
  else $error("llr record loaded without a trigger");

  // MEMORY PORTS
  assert property (@(posedge clk) disable iff (reset) !(rot_read && rot_we))
  else $error("rotation write collides with a scheduled read");

  assert property (@(posedge clk) disable iff (reset) !(tree_we && tree_read[tree_group]))
  else $error("tree write collides with a scheduled read");

  assert property (@(posedge clk) disable iff (reset) !(llr_read && llr_we))
  else $error("llr write collides with a scheduled read");

  // PREP STREAM
  logic [4:0] prep_beat;

  always_ff @(posedge clk) begin
    if (reset) prep_beat <= '0;
    else if (prep_valid && prep_ready) prep_beat <= prep_last ? '0 : prep_beat + 5'd1;
  end

  assert property (@(posedge clk) disable iff (reset || was_reset)
      prep_valid_q && !prep_ready_q |-> prep_valid && prep_kind == prep_kind_q &&
      prep_index == prep_index_q && prep_last == prep_last_q && prep_hdr == prep_hdr_q &&
      prep_data == prep_data_q)
  else $error("prep beat changed while stalled");

  assert property (@(posedge clk) disable iff (reset || was_reset)
      prep_valid && prep_beat != '0 && prep_valid_q |-> prep_hdr == prep_hdr_q)
  else $error("prep header changed within a context");

  if (LR_EN == 0) begin : g_prep_order
    prep_kind_e expect_kind;
    logic [3:0] expect_index;

    always_comb begin
      if (prep_beat == '0) begin
        expect_kind  = PREP_DIAG;
        expect_index = prep_index;
      end else if (prep_beat <= 5'(MAX_LAYERS)) begin
        expect_kind  = PREP_RCOL;
        expect_index = 4'(prep_beat - 5'd1);
      end else begin
        expect_kind  = PREP_QROW;
        expect_index = 4'(prep_beat - 5'd1 - 5'(MAX_LAYERS));
      end
    end

    assert property (@(posedge clk) disable iff (reset)
        prep_valid |-> prep_kind == expect_kind && prep_index == expect_index &&
        prep_last == (prep_beat == 5'(PREP_BEATS - 1)))
    else $error("prep beat %0d out of order", prep_beat);
  end

  assert property (@(posedge clk) disable iff (reset)
      prep_valid && prep_ready && prep_last |-> ##[0:READY_BUDGET] ready_set)
  else $error("context not written within %0d cycles of its last beat", READY_BUDGET);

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
  cover property (@(posedge clk) rb_req && rot_read);
  cover property (@(posedge clk) rb_ack);

endmodule

bind tgl_ctx tgl_ctx_check #(
    .NUM_BANKS(NUM_BANKS),
    .NUM_PRB  (NUM_PRB),
    .LR_EN    (LR_EN)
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
    .prep_valid   (prep.valid),
    .prep_ready   (prep.ready),
    .prep_last    (prep.last),
    .prep_kind    (prep.kind),
    .prep_index   (prep.index),
    .prep_hdr     (prep.hdr),
    .prep_data    (prep.data),
    .ready_set    (ready_set),
    .rot_read     (rot_read),
    .rot_we       (rot_we),
    .tree_read    (tree_read),
    .tree_we      (tree_we),
    .tree_group   (tree_wgroup),
    .llr_read     (llr_read),
    .llr_we       (llr_we),
    .rb_req       (rb.req),
    .rb_addr      (rb.addr),
    .rb_ack       (rb.ack)
);
