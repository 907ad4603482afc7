// Write side of the context store: prep beats to memory writes and tree fields.
module tgl_ctx_write
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_PRB    = tgl_pkg::NUM_PRB,
    // verilator lint_on VARHIDDEN
    parameter int CTX_W      = 10,
    parameter int ROT_AW     = 14,
    parameter int XFORM_AW   = 13,                // eight words of T, or of Tinv, per context
    parameter int LLR_REC_W  = 65,
    parameter int LR_EN      = 0,
    parameter int TREE_AHEAD = 3
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    tgl_prep_if.sink prep,

    // READ SCHEDULE
    input logic [1:0] rot_busy,        // rotation bank (word parity) read this cycle
    input logic       llr_busy,        // llr memory read this cycle
    input logic [1:0] xform_busy,      // transform bank (word parity) read this cycle
    input logic [3:0] tree_busy_ahead, // tree memory read TREE_AHEAD cycles from now

    // ROTATION MEMORY
    output logic              rot_we,
    output logic [ROT_AW-1:0] rot_addr,
    output logic [PREP_W-1:0] rot_wdata,

    // TREE MEMORIES
    output logic                  tree_we,
    output logic      [      1:0] tree_group,
    output logic      [CTX_W-1:0] tree_addr,
    output kb_level_t             tree_level[4], // levels 4g to 4g+3 of the row

    // TRANSFORM AND INVERSE MEMORIES
    output logic                xform_we,
    output logic [XFORM_AW-1:0] xform_addr,
    output logic                tinv_we,
    output logic [XFORM_AW-1:0] tinv_addr,
    output logic [  PREP_W-1:0] xform_wdata, // two rows of T or Tinv

    // LLR MEMORY
    output logic                 llr_we,
    output logic [    CTX_W-1:0] llr_addr,
    output logic [LLR_REC_W-1:0] llr_wdata,

    // CONTEXT DONE
    output logic                     ready_set,
    output logic                     ready_bank,
    output logic        [ PRB_W-1:0] ready_prb,
    output logic        [SLOT_W-1:0] ready_owner,
    output lll_status_t              ready_status
);

  localparam int SPLIT = RECIP_W / 2;  // the reciprocal is multiplied in two halves
  localparam int PART_W = DATA_W + SPLIT + 1;  // R times one part of the reciprocal
  localparam int SUM_W = DATA_W + RECIP_W + 1;
  localparam int SQ_W = 2 * DATA_W;
  localparam int NR_SHIFT = RECIP_FRAC + R_FRAC - NROW_FRAC;  // 13
  localparam int R2_SHIFT = 2 * R_FRAC - R2_FRAC;  // 12

  if (TREE_AHEAD != 3) begin : g_bad_ahead
    $error("tgl_ctx_write writes a tree row three cycles after its input stage");
  end

  if (XFORM_AW != CTX_W + 3) begin : g_bad_xform
    $error("the transform and inverse memories hold eight words per context");
  end

  function automatic logic [CTX_W-1:0] ctx_index(input logic bank, input logic [PRB_W-1:0] prb);
    return CTX_W'(int'(prb) + (bank ? NUM_PRB : 0));
  endfunction

  function automatic logic [DATA_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (DATA_W - 1) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
    if (value < -SUM_W'(2 ** (DATA_W - 1))) return {1'b1, {(DATA_W - 1) {1'b0}}};
    return value[DATA_W-1:0];
  endfunction

  function automatic logic signed [PART_W-1:0] times(input logic [DATA_W-1:0] entry,
                                                     input logic [SPLIT-1:0] part);
    return $signed(entry) * $signed({1'b0, part});
  endfunction

  function automatic logic [DATA_W-1:0] usaturate(input logic [SQ_W-1:0] value);
    if (value > SQ_W'(2 ** DATA_W - 1)) return '1;
    return value[DATA_W-1:0];
  endfunction

  // INPUT STAGE
  logic in_valid;
  prep_kind_e in_kind;
  logic [3:0] in_index;
  logic in_last;
  logic [PREP_W-1:0] in_data;
  logic [CTX_W-1:0] in_ctx;
  logic [ROT_AW-1:0] in_rot_addr;
  logic in_bank;
  logic [PRB_W-1:0] in_prb;
  logic [SLOT_W-1:0] in_slot;
  mod_e in_modulation;
  llr_base_t in_base;
  lll_status_t in_status;
  logic [DATA_W-1:0] in_diag;  // R[l][l] of an RCOL beat
  logic [DATA_W-1:0] in_column[MAX_LEVELS];  // R[i][l] of an RCOL beat
  logic in_is_rot;
  logic in_is_xform;
  logic in_is_tinv;
  logic in_advance;
  logic accept;

  logic [CTX_W-1:0] prep_ctx;
  logic [ROT_AW-1:0] prep_rot_addr;
  logic [4:0] prep_word;

  assign in_is_rot   = in_kind == PREP_DIAG || in_kind == PREP_QROW;
  assign in_is_xform = LR_EN != 0 && in_kind == PREP_T;
  assign in_is_tinv  = LR_EN != 0 && in_kind == PREP_TINV;

  // A tree row is written with the last level of its group, so that beat waits for a free port.
  // Only readback reads the inverse memory, and it waits for writes, so a TINV beat never waits.
  always_comb begin
    case (in_kind)
      PREP_DIAG, PREP_QROW: in_advance = !rot_busy[in_rot_addr[0]];
      PREP_RCOL: in_advance = in_index[1:0] != 2'd3 || !tree_busy_ahead[in_index[3:2]];
      PREP_T: in_advance = !in_is_xform || !xform_busy[in_index[0]];
      default: in_advance = 1'b1;
    endcase
    if (in_last && llr_busy) in_advance = 1'b0;
  end

  assign prep.ready = rst_n && !dp_reset && (!in_valid || in_advance);
  assign accept = prep.valid && prep.ready;

  assign prep_ctx = ctx_index(prep.hdr.bank, prep.hdr.prb);
  assign prep_word = prep.kind == PREP_DIAG ?
      5'(prep.index[0] ? ROT_BEAT_DISP : ROT_BEAT_RECIP) : {1'b0, prep.index};
  assign prep_rot_addr = ROT_AW'(prep_ctx) * ROT_AW'(ROT_BEATS) + ROT_AW'(prep_word);

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      in_valid <= 1'b0;
    end else if (accept) begin
      in_valid <= 1'b1;
    end else if (in_advance) begin
      in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_kind <= prep.kind;
      in_index <= prep.index;
      in_last <= prep.last;
      in_data <= prep.data;
      in_ctx <= prep_ctx;
      in_rot_addr <= prep_rot_addr;
      in_bank <= prep.hdr.bank;
      in_prb <= prep.hdr.prb;
      in_slot <= prep.hdr.slot;
      in_modulation <= prep.hdr.modulation;
      in_base.perm <= prep.hdr.perm;
      in_base.sigma2 <= prep.hdr.sigma2;
      in_base.inv_s2 <= prep.hdr.inv_s2;
      in_base.error <= prep.hdr.error;
      in_status <= LR_EN != 0 ? prep.status : '0;
      in_diag <= prep.data[DATA_W*prep.index+:DATA_W];
    end
  end

  // The multipliers take their own copy of the column, so the wide beat register drives only the
  // memories.
  always_ff @(posedge clk) begin
    if (accept && prep.kind == PREP_RCOL) begin
      for (int row = 0; row < MAX_LEVELS; row++) in_column[row] <= prep.data[DATA_W*row+:DATA_W];
    end
  end

  // ROTATION, TRANSFORM, INVERSE AND LLR WRITES
  assign rot_we = in_valid && in_advance && in_is_rot;
  assign rot_addr = in_rot_addr;
  assign rot_wdata = in_data;

  assign xform_we = in_valid && in_advance && in_is_xform;
  assign xform_addr = {in_ctx, in_index[2:0]};
  assign tinv_we = in_valid && in_advance && in_is_tinv;
  assign tinv_addr = {in_ctx, in_index[2:0]};
  assign xform_wdata = in_data;

  assign llr_we = in_valid && in_advance && in_last;
  assign llr_addr = in_ctx;

  if (LR_EN != 0) begin : g_llr_status
    assign llr_wdata = {in_status, in_base};
  end else begin : g_llr_base
    assign llr_wdata = LLR_REC_W'(in_base);
  end

  assign ready_set = llr_we;
  assign ready_bank = in_bank;
  assign ready_prb = in_prb;
  assign ready_owner = in_slot;
  assign ready_status = in_status;

  // RECIPROCALS AND BOUNDS
  logic        [RECIP_W-1:0] recip_q[MAX_LEVELS];
  logic signed [    Z_W-1:0] zmin_q [MAX_LEVELS];
  logic signed [    Z_W-1:0] zmax_q [MAX_LEVELS];

  always_ff @(posedge clk) begin
    if (in_valid && in_advance && in_kind == PREP_DIAG && !in_index[0]) begin
      for (int row = 0; row < MAX_LEVELS; row++) recip_q[row] <= in_data[RECIP_W*row+:RECIP_W];
    end
  end

  // Without the reduction every level takes the shifted constellation.
  always_ff @(posedge clk) begin
    if (LR_EN != 0 && in_valid && in_kind == PREP_BOUNDS) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        zmin_q[level] <= in_data[Z_W*level+:Z_W];
        zmax_q[level] <= in_data[MAX_LEVELS*Z_W+Z_W*level+:Z_W];
      end
    end else if (LR_EN == 0 && in_valid && in_kind == PREP_DIAG) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        zmin_q[level] <= omega_min(in_modulation);
        zmax_q[level] <= omega_max(in_modulation);
      end
    end
  end

  // PRODUCTS
  // Each product is split at the middle of the reciprocal, so a multiplier stays near 16 x 16.
  logic                     mul_valid;
  logic        [       3:0] mul_level;
  logic        [ CTX_W-1:0] mul_ctx;
  logic signed [PART_W-1:0] mul_high   [MAX_LEVELS];
  logic signed [PART_W-1:0] mul_low    [MAX_LEVELS];
  logic        [  SQ_W-1:0] mul_square;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= in_valid && in_advance && in_kind == PREP_RCOL;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_kind == PREP_RCOL) begin
      mul_level <= in_index;
      mul_ctx   <= in_ctx;
      for (int row = 0; row < MAX_LEVELS; row++) begin
        mul_high[row] <= times(in_column[row], recip_q[row][RECIP_W-1:SPLIT]);
        mul_low[row]  <= times(in_column[row], recip_q[row][SPLIT-1:0]);
      end
      mul_square <= SQ_W'($signed(in_diag) * $signed(in_diag));
    end
  end

  // SUMS
  logic                    sum_valid;
  logic        [      3:0] sum_level;
  logic        [CTX_W-1:0] sum_ctx;
  logic signed [SUM_W-1:0] sum_column [MAX_LEVELS];
  logic        [ SQ_W-1:0] sum_square;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid) begin
      sum_level <= mul_level;
      sum_ctx   <= mul_ctx;
      for (int row = 0; row < MAX_LEVELS; row++) begin
        sum_column[row] <= ((SUM_W'(mul_high[row]) <<< SPLIT) + SUM_W'(mul_low[row]) +
                            SUM_W'(1 << (NR_SHIFT - 1))) >>> NR_SHIFT;
      end
      sum_square <= (mul_square + SQ_W'(1 << (R2_SHIFT - 1))) >> R2_SHIFT;
    end
  end

  // LEVEL RECORDS
  logic                  level_valid;
  logic      [      3:0] level_index;
  logic      [CTX_W-1:0] level_ctx;
  kb_level_t             level_record;
  kb_level_t             held         [3];  // earlier levels of the group

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      level_index <= sum_level;
      level_ctx   <= sum_ctx;
      for (int row = 0; row < MAX_LEVELS; row++) begin
        level_record.column[row] <= row < int'(sum_level) ? saturate(sum_column[row]) : '0;
      end
      level_record.r2   <= usaturate(sum_square);
      level_record.zmin <= zmin_q[sum_level];
      level_record.zmax <= zmax_q[sum_level];
    end
  end

  always_ff @(posedge clk) begin
    if (level_valid && level_index[1:0] != 2'd3) held[level_index[1:0]] <= level_record;
  end

  // TREE ROW WRITE
  assign tree_we = level_valid && level_index[1:0] == 2'd3;
  assign tree_group = level_index[3:2];
  assign tree_addr = level_ctx;
  assign tree_level[0] = held[0];
  assign tree_level[1] = held[1];
  assign tree_level[2] = held[2];
  assign tree_level[3] = level_record;

endmodule
