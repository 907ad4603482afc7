// Write side of the context store: prep beats to memory writes and tree fields.
module tgl_ctx_write
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_PRB   = tgl_pkg::NUM_PRB,
    // verilator lint_on VARHIDDEN
    parameter int CTX_W     = 10,
    parameter int ROT_AW    = 13,
    parameter int LLR_REC_W = 65,
    parameter int LR_EN     = 0
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    tgl_prep_if.sink prep,

    // READ SCHEDULE
    input logic       rot_busy,        // rotation memory read this cycle
    input logic       llr_busy,        // llr memory read this cycle
    input logic [3:0] tree_busy_ahead, // tree memory read two cycles from now

    // ROTATION MEMORY
    output logic              rot_we,
    output logic [ROT_AW-1:0] rot_addr,
    output logic [PREP_W-1:0] rot_wdata,

    // TREE MEMORIES
    output logic                  tree_we,
    output logic      [      1:0] tree_group,
    output logic      [CTX_W-1:0] tree_addr,
    output kb_level_t             tree_level[4], // levels 4g to 4g+3 of the row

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

  localparam int COLS = MAX_LAYERS;  // complex columns of R
  localparam int PROD_W = DATA_W + RECIP_W + 1;
  localparam int SQ_W = 2 * DATA_W;
  localparam int NR_SHIFT = RECIP_FRAC + R_FRAC - NROW_FRAC;  // 13
  localparam int R2_SHIFT = 2 * R_FRAC - R2_FRAC;  // 12

  function automatic logic [CTX_W-1:0] ctx_index(input logic bank, input logic [PRB_W-1:0] prb);
    return CTX_W'(int'(prb) + (bank ? NUM_PRB : 0));
  endfunction

  function automatic logic [DATA_W-1:0] saturate(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(2 ** (DATA_W - 1) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
    if (value < -PROD_W'(2 ** (DATA_W - 1))) return {1'b1, {(DATA_W - 1) {1'b0}}};
    return value[DATA_W-1:0];
  endfunction

  function automatic logic [DATA_W-1:0] round_sat(input logic signed [PROD_W-1:0] value);
    return saturate((value + PROD_W'(1 << (NR_SHIFT - 1))) >>> NR_SHIFT);
  endfunction

  // The -Im entries round the negated product, because round half up is not symmetric.
  function automatic logic [DATA_W-1:0] round_sat_neg(input logic signed [PROD_W-1:0] value);
    return saturate((PROD_W'(1 << (NR_SHIFT - 1)) - value) >>> NR_SHIFT);
  endfunction

  function automatic logic [DATA_W-1:0] square_round(input logic [SQ_W-1:0] value);
    logic [SQ_W-1:0] shifted;
    shifted = (value + SQ_W'(1 << (R2_SHIFT - 1))) >> R2_SHIFT;
    if (shifted > SQ_W'(2 ** DATA_W - 1)) return '1;
    return shifted[DATA_W-1:0];
  endfunction

  // INPUT STAGE
  logic                       in_valid;
  prep_kind_e                 in_kind;
  logic        [         2:0] in_index;
  logic                       in_last;
  logic        [  PREP_W-1:0] in_data;
  logic        [   CTX_W-1:0] in_ctx;
  logic        [  ROT_AW-1:0] in_rot_addr;
  logic                       in_bank;
  logic        [   PRB_W-1:0] in_prb;
  logic        [  SLOT_W-1:0] in_slot;
  mod_e                       in_modulation;
  logic        [  PERM_W-1:0] in_perm;
  logic        [  DATA_W-1:0] in_sigma2;
  logic        [INV_S2_W-1:0] in_inv_s2;
  logic                       in_error;
  lll_status_t                in_status;
  logic        [  DATA_W-1:0] in_diag;  // Re r_jj of an RCOL beat
  logic                       in_is_rot;
  logic                       in_advance;
  logic                       accept;

  logic        [   CTX_W-1:0] prep_ctx;
  logic        [  ROT_AW-1:0] prep_rot_addr;
  logic        [         3:0] prep_beat;

  assign in_is_rot = in_kind == PREP_DIAG || in_kind == PREP_QROW;

  // The last beat also writes the llr memory, so it waits for both ports.
  always_comb begin
    in_advance = 1'b1;
    case (in_kind)
      PREP_DIAG, PREP_QROW: in_advance = !rot_busy && !(in_last && llr_busy);
      PREP_RCOL: in_advance = !in_index[0] || !tree_busy_ahead[in_index[2:1]];
      default: in_advance = !(in_last && llr_busy);
    endcase
  end

  assign prep.ready = rst_n && !dp_reset && (!in_valid || in_advance);
  assign accept = prep.valid && prep.ready;

  assign prep_ctx = ctx_index(prep.hdr.bank, prep.hdr.prb);
  assign prep_beat = prep.kind == PREP_DIAG ? 4'(ROT_BEATS - 1) : {1'b0, prep.index[2:0]};
  assign prep_rot_addr = ROT_AW'(prep_ctx) * ROT_AW'(ROT_BEATS) + ROT_AW'(prep_beat);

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
      in_kind  <= prep.kind;
      in_index <= prep.index[2:0];
      in_last  <= prep.last;
      in_data  <= prep.data;
      if (prep.kind == PREP_DIAG) in_data[PREP_W-1:MAX_LEVELS*DATA_W+COLS*RECIP_W] <= '0;
      in_ctx <= prep_ctx;
      in_rot_addr <= prep_rot_addr;
      in_bank <= prep.hdr.bank;
      in_prb <= prep.hdr.prb;
      in_slot <= prep.hdr.slot;
      in_modulation <= prep.hdr.modulation;
      in_perm <= prep.hdr.perm;
      in_sigma2 <= prep.hdr.sigma2;
      in_inv_s2 <= prep.hdr.inv_s2;
      in_error <= prep.hdr.error;
      in_status <= prep.status;
      in_diag <= prep.data[32*prep.index[2:0]+:DATA_W];
    end
  end

  // ROTATION AND LLR WRITES
  assign rot_we = in_valid && in_advance && in_is_rot;
  assign rot_addr = in_rot_addr;
  assign rot_wdata = in_data;

  assign llr_we = in_valid && in_advance && in_last;
  assign llr_addr = in_ctx;
  assign llr_wdata = LLR_REC_W'({in_error, in_inv_s2, in_sigma2, in_perm});

  assign ready_set = llr_we;
  assign ready_bank = in_bank;
  assign ready_prb = in_prb;
  assign ready_owner = in_slot;
  assign ready_status = LR_EN != 0 ? in_status : '0;

  // RECIPROCALS
  logic [RECIP_W-1:0] recip_q[COLS];

  always_ff @(posedge clk) begin
    if (in_valid && in_advance && in_kind == PREP_DIAG) begin
      for (int row = 0; row < COLS; row++) begin
        recip_q[row] <= in_data[MAX_LEVELS*DATA_W+row*RECIP_W+:RECIP_W];
      end
    end
  end

  // PRODUCTS
  logic                     mul_valid;
  logic        [       2:0] mul_column;
  logic        [ CTX_W-1:0] mul_ctx;
  mod_e                     mul_modulation;
  logic signed [PROD_W-1:0] mul_re         [COLS];
  logic signed [PROD_W-1:0] mul_im         [COLS];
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
      mul_column <= in_index;
      mul_ctx <= in_ctx;
      mul_modulation <= in_modulation;
      for (int row = 0; row < COLS; row++) begin
        mul_re[row] <= $signed(in_data[32*row+:DATA_W]) * $signed({1'b0, recip_q[row]});
        mul_im[row] <= $signed(in_data[32*row+DATA_W+:DATA_W]) * $signed({1'b0, recip_q[row]});
      end
      mul_square <= SQ_W'($signed(in_diag) * $signed(in_diag));
    end
  end

  // ROUNDED LEVELS
  logic                  round_valid;
  logic      [      2:0] round_column;
  logic      [CTX_W-1:0] round_ctx;
  kb_level_t             round_even;  // level 2j
  kb_level_t             round_odd;  // level 2j+1
  kb_level_t             pair_even;  // previous column, held for the row write
  kb_level_t             pair_odd;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      round_valid <= 1'b0;
    end else begin
      round_valid <= mul_valid;
    end
  end

  // Level 2j takes Re r_aj on row 2a and Im r_aj on row 2a+1. Level 2j+1 takes -Im r_aj on row 2a
  // and Re r_aj on row 2a+1, plus -Im r_jj on row 2j.
  always_ff @(posedge clk) begin
    if (mul_valid) begin
      round_column <= mul_column;
      round_ctx <= mul_ctx;
      for (int level = 0; level < MAX_LEVELS; level++) begin
        round_even.column[level] <= '0;
        round_odd.column[level]  <= '0;
        if (level < 2 * int'(mul_column)) begin
          round_even.column[level] <= level % 2 == 0 ? round_sat(mul_re[level/2]) :
              round_sat(mul_im[level/2]);
        end
        if (level < 2 * int'(mul_column) + 1) begin
          round_odd.column[level] <= level % 2 == 0 ? round_sat_neg(mul_im[level/2]) :
              round_sat(mul_re[level/2]);
        end
      end
      round_even.r2 <= square_round(mul_square);
      round_odd.r2 <= square_round(mul_square);
      round_even.zmin <= omega_min(mul_modulation);
      round_odd.zmin <= omega_min(mul_modulation);
      round_even.zmax <= omega_max(mul_modulation);
      round_odd.zmax <= omega_max(mul_modulation);
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid && !round_column[0]) begin
      pair_even <= round_even;
      pair_odd  <= round_odd;
    end
  end

  // TREE ROW WRITE
  assign tree_we = round_valid && round_column[0];
  assign tree_group = round_column[2:1];
  assign tree_addr = round_ctx;
  assign tree_level[0] = pair_even;
  assign tree_level[1] = pair_odd;
  assign tree_level[2] = round_even;
  assign tree_level[3] = round_odd;

endmodule
