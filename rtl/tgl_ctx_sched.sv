// Read schedule of the consumer loads, one slot per trigger in flight.
module tgl_ctx_sched
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_PRB    = tgl_pkg::NUM_PRB,
    // verilator lint_on VARHIDDEN
    parameter int CTX_W      = 10,
    parameter int ROT_AW     = 14,
    parameter int XFORM_AW   = 13,
    parameter int LR_EN      = 0,
    parameter int TREE_AHEAD = 3,
    parameter int LLR_BEAT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    // TRIGGER
    input logic             trigger,
    input logic             trigger_bank,
    input logic [PRB_W-1:0] trigger_prb,
    input logic             trigger_entry,

    // ROTATION READS
    output logic              rot_read,  // one cycle ahead of the memory port
    output logic [ROT_AW-1:0] rot_addr,
    output logic [       4:0] rot_beat,
    output logic              rot_entry,

    // TREE READS
    output logic [      3:0] tree_read,
    output logic [CTX_W-1:0] tree_addr      [4],
    output logic [      1:0] tree_level     [4],  // level within the group
    output logic [      3:0] tree_entry,
    output logic [      3:0] tree_busy_ahead,

    // LLR READS
    output logic                  llr_read,    // base record
    output logic [     CTX_W-1:0] llr_addr,
    output logic                  xform_read,  // words of T
    output logic [  XFORM_AW-1:0] xform_addr,
    output logic [LLR_BEAT_W-1:0] llr_beat,
    output logic                  llr_entry
);

  // OFFSETS
  // A memory is read two cycles before its load cycle: one for the read and one for the output
  // register. The slot match is registered, so it is taken three cycles before. The rotation
  // memory has a register stage in front of its port, so its match is taken four cycles before.
  localparam int ROT_OFF = LOAD_SLACK;
  localparam int LLR_BEATS = LR_EN != 0 ? LLR_LD_BEATS_LR : 1;
  localparam int LLR_OFF = LLR_START + LOAD_SLACK;
  localparam int LAST_AGE = LLR_OFF;
  localparam int NUM_SLOTS = LAST_AGE / RUN_CYCLES + 1;
  localparam int AGE_W = $clog2(LAST_AGE + 1);
  localparam int SLOT_IDX_W = $clog2(NUM_SLOTS);

  if (LLR_BEATS > 2 ** LLR_BEAT_W) begin : g_bad_beat
    $error("%0d llr load beats do not fit a %0d-bit beat index", LLR_BEATS, LLR_BEAT_W);
  end

  if (XFORM_AW != CTX_W + 3) begin : g_bad_xform
    $error("the transform memory holds eight words per context");
  end

  function automatic int tree_off(input int level);
    return stage_start(MAX_LEVELS - 1 - level) + LOAD_SLACK;
  endfunction

  function automatic logic [CTX_W-1:0] ctx_index(input logic bank, input logic [PRB_W-1:0] prb);
    return CTX_W'(int'(prb) + (bank ? NUM_PRB : 0));
  endfunction

  // SLOTS
  logic                  slot_valid[NUM_SLOTS];
  logic [     AGE_W-1:0] slot_age  [NUM_SLOTS];
  logic [     CTX_W-1:0] slot_ctx  [NUM_SLOTS];
  logic                  slot_entry[NUM_SLOTS];
  logic [SLOT_IDX_W-1:0] slot_next;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      slot_next <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_valid[slot] <= 1'b0;
        slot_age[slot]   <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_valid[slot]) begin
          slot_age[slot] <= slot_age[slot] + AGE_W'(1);
          if (slot_age[slot] == AGE_W'(LAST_AGE)) slot_valid[slot] <= 1'b0;
        end
      end
      if (trigger) begin
        slot_valid[slot_next] <= 1'b1;
        slot_age[slot_next] <= AGE_W'(1);
        slot_next <= slot_next == SLOT_IDX_W'(NUM_SLOTS - 1) ? '0 : slot_next + SLOT_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trigger) begin
      slot_ctx[slot_next]   <= ctx_index(trigger_bank, trigger_prb);
      slot_entry[slot_next] <= trigger_entry;
    end
  end

  // ROTATION
  logic             rot_start;
  logic [CTX_W-1:0] rot_start_ctx;
  logic             rot_start_entry;

  always_comb begin
    rot_start = 1'b0;
    rot_start_ctx = '0;
    rot_start_entry = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_valid[slot] && slot_age[slot] == AGE_W'(ROT_OFF - 4)) begin
        rot_start = 1'b1;
        rot_start_ctx = slot_ctx[slot];
        rot_start_entry = slot_entry[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      rot_read <= 1'b0;
      rot_beat <= '0;
    end else if (rot_start) begin
      rot_read <= 1'b1;
      rot_beat <= '0;
    end else if (rot_read) begin
      rot_read <= rot_beat != 5'(ROT_BEATS - 1);
      rot_beat <= rot_beat + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_start) begin
      rot_addr  <= ROT_AW'(rot_start_ctx) * ROT_AW'(ROT_BEATS);
      rot_entry <= rot_start_entry;
    end else if (rot_read) begin
      rot_addr <= rot_addr + ROT_AW'(1);
    end
  end

  // TREE GROUPS
  // The four levels of a group load within 33 cycles, less than the trigger spacing, so the reads
  // of one group never collide across triggers.
  for (genvar group = 0; group < 4; group++) begin : g_group
    if (tree_off(4 * group) - tree_off(4 * group + 3) >= RUN_CYCLES) begin : g_spread
      $error("levels of tree group %0d load too far apart to share a memory", group);
    end

    logic             match;
    logic [CTX_W-1:0] match_ctx;
    logic [      1:0] match_level;
    logic             match_entry;
    logic             ahead;

    always_comb begin
      match = 1'b0;
      match_ctx = '0;
      match_level = '0;
      match_entry = 1'b0;
      ahead = 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int level = 0; level < 4; level++) begin
          if (slot_valid[slot] && slot_age[slot] == AGE_W'(tree_off(4 * group + level) - 3)) begin
            match = 1'b1;
            match_ctx = slot_ctx[slot];
            match_level = 2'(level);
            match_entry = slot_entry[slot];
          end
          if (slot_valid[slot] && slot_age[slot] == AGE_W'(tree_off(
                  4 * group + level
              ) - 2 - TREE_AHEAD)) begin
            ahead = 1'b1;
          end
        end
      end
    end

    assign tree_busy_ahead[group] = ahead;

    always_ff @(posedge clk) begin
      if (!rst_n || dp_reset) begin
        tree_read[group] <= 1'b0;
      end else begin
        tree_read[group] <= match;
      end
    end

    always_ff @(posedge clk) begin
      if (match) begin
        tree_addr[group]  <= match_ctx;
        tree_level[group] <= match_level;
        tree_entry[group] <= match_entry;
      end
    end
  end

  // LLR
  logic             llr_match;
  logic [CTX_W-1:0] llr_match_ctx;
  logic             llr_match_entry;

  always_comb begin
    llr_match = 1'b0;
    llr_match_ctx = '0;
    llr_match_entry = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_valid[slot] && slot_age[slot] == AGE_W'(LLR_OFF - 3)) begin
        llr_match = 1'b1;
        llr_match_ctx = slot_ctx[slot];
        llr_match_entry = slot_entry[slot];
      end
    end
  end

  // Beat 0 reads the base record, and in reduction builds beats 1 to 8 read the words of T, which
  // alternate between the transform banks.
  logic llr_loading;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      llr_loading <= 1'b0;
      llr_beat <= '0;
    end else if (llr_match) begin
      llr_loading <= 1'b1;
      llr_beat <= '0;
    end else if (llr_loading) begin
      llr_loading <= int'(llr_beat) != LLR_BEATS - 1;
      llr_beat <= llr_beat + LLR_BEAT_W'(1);
    end
  end

  assign llr_read   = llr_loading && llr_beat == '0;
  assign xform_read = LR_EN != 0 && llr_loading && llr_beat != '0;
  assign xform_addr = {llr_addr, 3'(llr_beat - LLR_BEAT_W'(1))};

  always_ff @(posedge clk) begin
    if (llr_match) begin
      llr_addr  <= llr_match_ctx;
      llr_entry <= llr_match_entry;
    end
  end

endmodule
