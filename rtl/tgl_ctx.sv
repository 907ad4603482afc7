// Context store of one slot: context states, field memories, consumer loads and readback.
module tgl_ctx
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

    tgl_ctl_if.unit   ctl,
    tgl_prep_if.sink  prep,
    tgl_ctx_ch_if.ctx ch,
    tgl_ctx_re_if.ctx re,
    tgl_rel_if.sink   rel,
    tgl_rot_ld_if.ctx rot_ld,
    tgl_kb_ld_if.ctx  kb_ld,
    tgl_llr_ld_if.ctx llr_ld,
    tgl_rb_if.ctx     rb,
    tgl_evt_if.ctx    evt
);

  // MEMORY SHAPES
  // Depth and width are rounded up where the wrapper tiles macros, so that it settles on few
  // large macros rather than many small ones.
  localparam int FLOP_BITS = 4096;
  localparam int NUM_CTX = NUM_BANKS * NUM_PRB;
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int GROUPS = MAX_LEVELS / 4;
  localparam int LLR_REC_W = PERM_W + DATA_W + INV_S2_W + 1;

  function automatic int mem_depth(input int depth, input int width);
    return depth * width > FLOP_BITS ? (depth + 255) / 256 * 256 : depth;
  endfunction

  function automatic int mem_width(input int depth, input int width, input int quantum);
    return depth * width > FLOP_BITS ? (width + quantum - 1) / quantum * quantum : width;
  endfunction

  function automatic int level_width(input int level);
    return level * DATA_W + 2 * DATA_W;
  endfunction

  function automatic int level_base(input int group, input int slot);
    int base = 0;
    for (int index = 0; index < slot; index++) base += level_width(4 * group + index);
    return base;
  endfunction

  function automatic int group_width(input int group);
    return level_base(group, 4);
  endfunction

  localparam int ROT_DEPTH = mem_depth(NUM_CTX * ROT_BEATS, PREP_W);
  localparam int ROT_AW = $clog2(ROT_DEPTH);
  localparam int LLR_DEPTH = mem_depth(NUM_CTX, LLR_REC_W);
  localparam int LLR_WIDTH = mem_width(NUM_CTX, LLR_REC_W, 128);

  if (LR_EN != 0) begin : g_lr_unsupported
    $error("tgl_ctx has no reduction memories yet, build it with LR_EN = 0");
  end

  // READ SCHEDULE SIGNALS
  logic                        rot_read;
  logic        [   ROT_AW-1:0] rot_raddr;
  logic        [          3:0] rot_rbeat;
  logic                        rot_rentry;
  logic        [          3:0] tree_read;
  logic        [    CTX_W-1:0] tree_raddr      [4];
  logic        [          1:0] tree_rlevel     [4];
  logic        [          3:0] tree_rentry;
  logic                        llr_read;
  logic        [    CTX_W-1:0] llr_raddr;
  logic                        llr_rentry;

  // READBACK QUERY SIGNALS
  logic                        rb_req_bank;
  logic        [    PRB_W-1:0] rb_req_prb;
  ctx_state_e                  rb_ctx_state;
  logic        [   SLOT_W-1:0] rb_ctx_owner;
  logic        [         31:0] rb_state_word;

  // WRITE SIDE SIGNALS
  logic                        rot_we;
  logic        [   ROT_AW-1:0] rot_waddr;
  logic        [   PREP_W-1:0] rot_wdata;
  logic                        tree_we;
  logic        [          1:0] tree_wgroup;
  logic        [    CTX_W-1:0] tree_waddr;
  kb_level_t                   tree_wlevel     [4];
  logic                        llr_we;
  logic        [    CTX_W-1:0] llr_waddr;
  logic        [LLR_REC_W-1:0] llr_wdata;
  logic                        ready_set;
  logic                        ready_done;
  logic                        ready_bank;
  logic        [    PRB_W-1:0] ready_prb;
  logic        [   SLOT_W-1:0] ready_owner;
  lll_status_t                 ready_status;
  logic        [          3:0] tree_busy_ahead;

  // CONTEXT STATE
  tgl_ctx_state #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_PRB  (NUM_PRB)
  ) u_state (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_reset     (ctl.dp_reset),
      .claim        (ch.claim),
      .claim_bank   (ch.bank),
      .claim_prb    (ch.prb),
      .claim_owner  (ch.owner),
      .claim_free   (ch.is_free),
      .ready_set    (ready_set),
      .ready_bank   (ready_bank),
      .ready_prb    (ready_prb),
      .ready_owner  (ready_owner),
      .ready_done   (ready_done),
      .release_valid(rel.valid),
      .release_bank (rel.bank),
      .release_slot (rel.slot),
      .query_bank   (re.bank),
      .query_prb    (re.prb),
      .query_state  (re.state),
      .query_owner  (re.owner),
      .readback_bank (rb_req_bank),
      .readback_prb  (rb_req_prb),
      .readback_state(rb_ctx_state),
      .readback_owner(rb_ctx_owner)
  );

  // WRITE SIDE
  tgl_ctx_write #(
      .NUM_PRB  (NUM_PRB),
      .CTX_W    (CTX_W),
      .ROT_AW   (ROT_AW),
      .LLR_REC_W(LLR_REC_W),
      .LR_EN    (LR_EN)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_reset       (ctl.dp_reset),
      .prep           (prep),
      .rot_busy       (rot_read),
      .llr_busy       (llr_read),
      .tree_busy_ahead(tree_busy_ahead),
      .rot_we         (rot_we),
      .rot_addr       (rot_waddr),
      .rot_wdata      (rot_wdata),
      .tree_we        (tree_we),
      .tree_group     (tree_wgroup),
      .tree_addr      (tree_waddr),
      .tree_level     (tree_wlevel),
      .llr_we         (llr_we),
      .llr_addr       (llr_waddr),
      .llr_wdata      (llr_wdata),
      .ready_set      (ready_set),
      .ready_bank     (ready_bank),
      .ready_prb      (ready_prb),
      .ready_owner    (ready_owner),
      .ready_status   (ready_status)
  );

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      evt.ctx_ready <= 1'b0;
      evt.lll_cap <= 1'b0;
      evt.lll_overflow <= 1'b0;
      evt.lll_degenerate <= 1'b0;
    end else begin
      evt.ctx_ready <= ready_done;
      evt.lll_cap <= ready_set && ready_status.cap_reached;
      evt.lll_overflow <= ready_set && ready_status.overflow;
      evt.lll_degenerate <= ready_set && ready_status.degenerate;
    end
  end

  logic unused_swaps;

  assign unused_swaps = ^ready_status.swaps;

  // READ SCHEDULE
  tgl_ctx_sched #(
      .NUM_PRB(NUM_PRB),
      .CTX_W  (CTX_W),
      .ROT_AW (ROT_AW)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_reset       (ctl.dp_reset),
      .trigger        (re.trigger),
      .trigger_bank   (re.bank),
      .trigger_prb    (re.prb),
      .trigger_entry  (re.entry),
      .rot_read       (rot_read),
      .rot_addr       (rot_raddr),
      .rot_beat       (rot_rbeat),
      .rot_entry      (rot_rentry),
      .tree_read      (tree_read),
      .tree_addr      (tree_raddr),
      .tree_level     (tree_rlevel),
      .tree_entry     (tree_rentry),
      .tree_busy_ahead(tree_busy_ahead),
      .llr_read       (llr_read),
      .llr_addr       (llr_raddr),
      .llr_entry      (llr_rentry)
  );

  // READBACK REQUEST
  typedef enum logic [1:0] {
    RB_IDLE,
    RB_WAIT,
    RB_READ,
    RB_ACK
  } rb_state_e;

  typedef enum logic [1:0] {
    RB_NONE,
    RB_ROT,
    RB_TREE,
    RB_LLR
  } rb_target_e;

  localparam logic [3:0] RB_FIELD_STATE = 4'hF;

  rb_state_e               rb_state;
  rb_target_e              rb_target;
  logic       [ROT_AW-1:0] rb_rot_addr;
  logic       [ CTX_W-1:0] rb_ctx;
  logic       [       3:0] rb_field;
  logic       [      11:0] rb_word;
  logic       [      31:0] rb_data_q;
  logic                    rb_free;
  logic                    rb_issue;

  logic       [       3:0] rb_req_field;
  logic       [      11:0] rb_req_word;
  logic                    rb_req_in_range;
  logic       [ CTX_W-1:0] rb_req_ctx;
  rb_target_e              rb_req_target;
  logic       [       3:0] rb_req_beat;

  assign rb_req_prb = rb.addr[PRB_W-1:0];
  assign rb_req_bank = rb.addr[9];
  assign rb_req_field = rb.addr[15:12];
  assign rb_req_word = rb.addr[27:16];
  assign rb_req_in_range = int'(rb_req_bank) < NUM_BANKS && int'(rb_req_prb) < NUM_PRB;
  assign rb_req_ctx = CTX_W'(int'(rb_req_prb) + (rb_req_bank ? NUM_PRB : 0));

  // Words that hold no stored bit read as zero without a memory access.
  always_comb begin
    rb_req_target = RB_NONE;
    rb_req_beat   = 4'(ROT_BEATS - 1);
    if (rb_req_in_range) begin
      case (rb_req_field)
        4'd0: begin
          if (rb_req_word < 12'd128) rb_req_target = RB_ROT;
          rb_req_beat = {1'b0, rb_req_word[6:4]};
        end
        4'd1: begin
          if (rb_req_word < 12'd256 &&
              (rb_req_word[3:0] < rb_req_word[7:4] || rb_req_word[3:0] == 4'd15)) begin
            rb_req_target = RB_TREE;
          end
        end
        4'd2: if (rb_req_word < 12'd3) rb_req_target = RB_LLR;
        4'd3: if (rb_req_word < 12'(MAX_LEVELS + MAX_LAYERS)) rb_req_target = RB_ROT;
        RB_FIELD_STATE: rb_req_target = RB_NONE;
        default: rb_req_target = RB_NONE;
      endcase
    end
  end

  always_comb begin
    case (rb_target)
      RB_ROT:  rb_free = !rot_read && !rot_we;
      RB_TREE: rb_free = !tree_read[rb_word[7:6]] && !(tree_we && tree_wgroup == rb_word[7:6]);
      RB_LLR:  rb_free = !llr_read && !llr_we;
      default: rb_free = 1'b1;
    endcase
  end

  assign rb_issue = rb_state == RB_WAIT && rb_target != RB_NONE && rb_free;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      rb_state <= RB_IDLE;
    end else begin
      case (rb_state)
        RB_IDLE: if (rb.req) rb_state <= RB_WAIT;
        RB_WAIT: begin
          if (rb_target == RB_NONE) rb_state <= RB_ACK;
          else if (rb_free) rb_state <= RB_READ;
        end
        RB_READ: rb_state <= RB_ACK;
        default: rb_state <= RB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rb_state == RB_IDLE && rb.req) begin
      rb_target <= rb_req_target;
      rb_ctx <= rb_req_ctx;
      rb_rot_addr <= ROT_AW'(rb_req_ctx) * ROT_AW'(ROT_BEATS) + ROT_AW'(rb_req_beat);
      rb_field <= rb_req_field;
      rb_word <= rb_req_word;
    end
  end

  assign rb.ack  = rb_state == RB_ACK;
  assign rb.data = rb_data_q;

  // ROTATION MEMORY
  logic              rot_en;
  logic [ROT_AW-1:0] rot_addr;
  logic [PREP_W-1:0] rot_rdata;
  logic              rot_return;
  logic [       3:0] rot_return_beat;
  logic              rot_return_entry;

  assign rot_en   = rot_read || rot_we || (rb_issue && rb_target == RB_ROT);
  assign rot_addr = rot_read ? rot_raddr : rot_we ? rot_waddr : rb_rot_addr;

  tgl_ram_sp #(
      .DEPTH(ROT_DEPTH),
      .WIDTH(PREP_W)
  ) u_rot_mem (
      .clk  (clk),
      .en   (rot_en),
      .we   (!rot_read && rot_we),
      .addr (rot_addr),
      .wdata(rot_wdata),
      .rdata(rot_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      rot_return   <= 1'b0;
      rot_ld.valid <= 1'b0;
    end else begin
      rot_return   <= rot_read;
      rot_ld.valid <= rot_return;
    end
  end

  always_ff @(posedge clk) begin
    rot_return_beat  <= rot_rbeat;
    rot_return_entry <= rot_rentry;
    if (rot_return) begin
      rot_ld.beat  <= rot_return_beat;
      rot_ld.entry <= rot_return_entry;
      rot_ld.data  <= rot_rdata;
    end
  end

  // TREE MEMORIES
  logic [31:0] tree_rb_word[GROUPS];

  for (genvar group = 0; group < GROUPS; group++) begin : g_tree
    localparam int RAW_W = group_width(group);
    localparam int DEPTH = mem_depth(NUM_CTX, RAW_W);
    localparam int WIDTH = mem_width(NUM_CTX, RAW_W, 256);

    logic                     en;
    logic                     write;
    logic                     rb_read;
    logic [$clog2(DEPTH)-1:0] addr;
    logic [        WIDTH-1:0] wdata;
    logic [        WIDTH-1:0] rdata;
    logic                     return_valid;
    logic [              1:0] return_level;
    logic                     return_entry;
    logic [             31:0] rb_word_k    [4];

    assign write = tree_we && tree_wgroup == 2'(group);
    assign rb_read = rb_issue && rb_target == RB_TREE && rb_word[7:6] == 2'(group);
    assign en = tree_read[group] || write || rb_read;
    assign addr = tree_read[group] ? $bits(
        addr
    )'(tree_raddr[group]) : write ? $bits(
        addr
    )'(tree_waddr) : $bits(
        addr
    )'(rb_ctx);

    // ROW PACKING
    always_comb begin
      wdata = '0;
      for (int slot = 0; slot < 4; slot++) begin
        for (int column = 0; column < 4 * group + slot; column++) begin
          wdata[level_base(group, slot)+column*DATA_W+:DATA_W] = tree_wlevel[slot].column[column];
        end
        wdata[level_base(group, slot)+(4*group+slot)*DATA_W+:2*DATA_W] = {
            tree_wlevel[slot].zmax, tree_wlevel[slot].zmin, tree_wlevel[slot].r2};
      end
    end

    tgl_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tree_mem (
        .clk  (clk),
        .en   (en),
        .we   (!tree_read[group] && write),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n || ctl.dp_reset) begin
        return_valid <= 1'b0;
      end else begin
        return_valid <= tree_read[group];
      end
    end

    always_ff @(posedge clk) begin
      return_level <= tree_rlevel[group];
      return_entry <= tree_rentry[group];
    end

    // LEVEL OUTPUTS
    for (genvar slot = 0; slot < 4; slot++) begin : g_level
      localparam int LEVEL = 4 * group + slot;
      localparam int BASE = level_base(group, slot);

      logic [level_width(LEVEL)-1:0] record;

      logic valid;
      logic entry;

      always_ff @(posedge clk) begin
        if (!rst_n || ctl.dp_reset) begin
          valid <= 1'b0;
        end else begin
          valid <= return_valid && return_level == 2'(slot);
        end
      end

      always_ff @(posedge clk) begin
        if (return_valid && return_level == 2'(slot)) begin
          entry  <= return_entry;
          record <= rdata[BASE+:level_width(LEVEL)];
        end
      end

      assign kb_ld.valid[LEVEL] = valid;
      assign kb_ld.entry[LEVEL] = entry;

      always_comb begin
        kb_ld.data[LEVEL] = '0;
        for (int column = 0; column < LEVEL; column++) begin
          kb_ld.data[LEVEL].column[column] = record[column*DATA_W+:DATA_W];
        end
        kb_ld.data[LEVEL].r2   = record[LEVEL*DATA_W+:DATA_W];
        kb_ld.data[LEVEL].zmin = record[LEVEL*DATA_W+DATA_W+:Z_W];
        kb_ld.data[LEVEL].zmax = record[LEVEL*DATA_W+DATA_W+Z_W+:Z_W];
      end

      // Readback word 16l+i: column i below the diagonal, or r2 and bounds at i = 15.
      always_comb begin
        rb_word_k[slot] = '0;
        for (int column = 0; column < LEVEL; column++) begin
          if (rb_word[3:0] == 4'(column)) begin
            rb_word_k[slot] = {16'd0, rdata[BASE+column*DATA_W+:DATA_W]};
          end
        end
        if (rb_word[3:0] == 4'd15) rb_word_k[slot] = rdata[BASE+LEVEL*DATA_W+:2*DATA_W];
      end
    end

    assign tree_rb_word[group] = rb_word_k[rb_word[5:4]];
  end

  // LLR MEMORY
  logic                         llr_en;
  logic [$clog2(LLR_DEPTH)-1:0] llr_addr;
  logic [        LLR_WIDTH-1:0] llr_rdata;
  logic                         llr_return;
  logic                         llr_return_entry;
  logic [        LLR_REC_W-1:0] llr_record;

  assign llr_en = llr_read || llr_we || (rb_issue && rb_target == RB_LLR);
  assign llr_addr = llr_read ? $bits(
      llr_addr
  )'(llr_raddr) : llr_we ? $bits(
      llr_addr
  )'(llr_waddr) : $bits(
      llr_addr
  )'(rb_ctx);

  tgl_ram_sp #(
      .DEPTH(LLR_DEPTH),
      .WIDTH(LLR_WIDTH)
  ) u_llr_mem (
      .clk  (clk),
      .en   (llr_en),
      .we   (!llr_read && llr_we),
      .addr (llr_addr),
      .wdata(LLR_WIDTH'(llr_wdata)),
      .rdata(llr_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      llr_return   <= 1'b0;
      llr_ld.valid <= 1'b0;
    end else begin
      llr_return   <= llr_read;
      llr_ld.valid <= llr_return;
    end
  end

  always_ff @(posedge clk) begin
    llr_return_entry <= llr_rentry;
    if (llr_return) begin
      llr_ld.entry <= llr_return_entry;
      llr_record   <= llr_rdata[LLR_REC_W-1:0];
    end
  end

  if (LLR_WIDTH > LLR_REC_W) begin : g_llr_pad
    logic unused_pad;

    assign unused_pad = ^llr_rdata[LLR_WIDTH-1:LLR_REC_W];
  end

  // Without reduction T is the identity.
  always_comb begin
    llr_ld.data = '0;
    {llr_ld.data.error, llr_ld.data.inv_s2, llr_ld.data.sigma2, llr_ld.data.perm} = llr_record;
    for (int level = 0; level < MAX_LEVELS; level++) llr_ld.data.t[level][level] = Z_W'(1);
  end

  // READBACK DATA
  // The state word is captured with the request, since the state vector sits in flops.
  assign rb_state_word = {7'd0, rb_ctx_owner, 14'd0, 2'(rb_ctx_state)};

  always_ff @(posedge clk) begin
    if (rb_state == RB_IDLE && rb.req) begin
      rb_data_q <= (rb_req_field == RB_FIELD_STATE && rb_req_in_range && rb_req_word == '0) ? rb_state_word : '0;
    end else if (rb_state == RB_WAIT && rb_target == RB_NONE) begin
      rb_data_q <= rb_data_q;
    end else if (rb_state == RB_READ) begin
      rb_data_q <= '0;
      case (rb_target)
        RB_ROT: begin
          if (rb_field == 4'd0) begin
            rb_data_q <= rot_rdata[32*rb_word[3:0]+:32];
          end else if (rb_word < 12'(MAX_LEVELS)) begin
            rb_data_q <= {16'd0, rot_rdata[DATA_W*rb_word[3:0]+:DATA_W]};
          end else begin
            rb_data_q <= 32'(rot_rdata[MAX_LEVELS*DATA_W+RECIP_W*rb_word[2:0]+:RECIP_W]);
          end
        end
        RB_TREE: rb_data_q <= tree_rb_word[rb_word[7:6]];
        default: begin
          case (rb_word[1:0])
            2'd0: rb_data_q <= 32'(llr_rdata[PERM_W-1:0]);
            2'd1: rb_data_q <= 32'(llr_rdata[PERM_W+:DATA_W]);
            default: rb_data_q <= 32'(llr_rdata[PERM_W+DATA_W+:INV_S2_W]);
          endcase
        end
      endcase
    end
  end

endmodule
