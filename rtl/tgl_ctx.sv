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
  localparam int BASE_W = $bits(llr_base_t);
  localparam int STATUS_W = $bits(lll_status_t);
  localparam int LLR_REC_W = BASE_W + (LR_EN != 0 ? STATUS_W : 0);
  localparam int XFORM_WORDS = 8;  // two rows of T, or of Tinv, per word
  localparam int XFORM_AW = CTX_W + $clog2(XFORM_WORDS);
  localparam int BANKS = 2;  // even and odd words of the rotation and transform memories
  localparam int TREE_AHEAD = 3;  // write stages from the prep input to a tree row write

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

  localparam int ROT_AW = $clog2(NUM_CTX * ROT_BEATS);
  localparam int ROT_BANK_DEPTH = mem_depth(NUM_CTX * ROT_BEATS / BANKS, PREP_W);
  localparam int ROT_BANK_AW = $clog2(ROT_BANK_DEPTH);
  localparam int LLR_DEPTH = mem_depth(NUM_CTX, LLR_REC_W);
  localparam int LLR_WIDTH = mem_width(NUM_CTX, LLR_REC_W, 128);
  localparam int XFORM_BANK_DEPTH = mem_depth(NUM_CTX * XFORM_WORDS / BANKS, PREP_W);
  localparam int XFORM_BANK_AW = $clog2(XFORM_BANK_DEPTH);
  localparam int TINV_DEPTH = mem_depth(NUM_CTX * XFORM_WORDS, PREP_W);
  localparam int TINV_AW = $clog2(TINV_DEPTH);
  localparam int LLR_BEAT_W = $clog2(LLR_LD_BEATS_LR);

  // READ SCHEDULE SIGNALS
  logic        [     BANKS-1:0] rot_busy;  // bank read at the port in the next cycle
  logic        [     BANKS-1:0] xform_busy;
  logic                         rot_read;  // request, at the port one cycle later
  logic        [    ROT_AW-1:0] rot_raddr;
  logic        [           4:0] rot_rbeat;
  logic                         rot_rentry;
  logic        [           3:0] tree_read;
  logic        [     CTX_W-1:0] tree_raddr                                           [4];
  logic        [           1:0] tree_rlevel                                          [4];
  logic        [           3:0] tree_rentry;
  logic                         llr_read;
  logic        [     CTX_W-1:0] llr_raddr;
  logic                         xform_read;
  logic        [  XFORM_AW-1:0] xform_raddr;
  logic        [LLR_BEAT_W-1:0] llr_rbeat;
  logic                         llr_rentry;

  // READBACK SIGNALS
  logic                         rb_req_bank;
  logic        [     PRB_W-1:0] rb_req_prb;
  ctx_state_e                   rb_ctx_state;
  logic        [    SLOT_W-1:0] rb_ctx_owner;
  logic                         rb_rot_read;
  logic                         rb_tree_read;
  logic                         rb_llr_read;
  logic                         rb_xform_read;
  logic                         rb_tinv_read;
  logic        [    ROT_AW-1:0] rb_rot_addr;
  logic        [     CTX_W-1:0] rb_ctx;
  logic        [  XFORM_AW-1:0] rb_xform_addr;  // T or Tinv word
  logic        [           7:0] rb_word;  // low byte of the word index

  // WRITE SIDE SIGNALS
  logic                         rot_we;
  logic        [    ROT_AW-1:0] rot_waddr;
  logic        [    PREP_W-1:0] rot_wdata;
  logic                         tree_we;
  logic        [           1:0] tree_wgroup;
  logic        [     CTX_W-1:0] tree_waddr;
  kb_level_t                    tree_wlevel                                          [4];
  logic                         xform_we;
  logic        [  XFORM_AW-1:0] xform_waddr;
  logic                         tinv_we;
  logic        [  XFORM_AW-1:0] tinv_waddr;
  logic        [    PREP_W-1:0] xform_wdata;
  logic                         llr_we;
  logic        [     CTX_W-1:0] llr_waddr;
  logic        [ LLR_REC_W-1:0] llr_wdata;
  logic                         ready_set;
  logic                         ready_done;
  logic                         ready_bank;
  logic        [     PRB_W-1:0] ready_prb;
  logic        [    SLOT_W-1:0] ready_owner;
  lll_status_t                  ready_status;
  logic        [           3:0] tree_busy_ahead;

  // CONTEXT STATE
  tgl_ctx_state #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_PRB  (NUM_PRB)
  ) u_state (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_reset      (ctl.dp_reset),
      .claim         (ch.claim),
      .claim_bank    (ch.bank),
      .claim_prb     (ch.prb),
      .claim_owner   (ch.owner),
      .claim_free    (ch.is_free),
      .ready_set     (ready_set),
      .ready_bank    (ready_bank),
      .ready_prb     (ready_prb),
      .ready_owner   (ready_owner),
      .ready_done    (ready_done),
      .release_valid (rel.valid),
      .release_bank  (rel.bank),
      .release_slot  (rel.slot),
      .query_bank    (re.bank),
      .query_prb     (re.prb),
      .query_state   (re.state),
      .query_owner   (re.owner),
      .readback_bank (rb_req_bank),
      .readback_prb  (rb_req_prb),
      .readback_state(rb_ctx_state),
      .readback_owner(rb_ctx_owner)
  );

  // WRITE SIDE
  tgl_ctx_write #(
      .NUM_PRB   (NUM_PRB),
      .CTX_W     (CTX_W),
      .ROT_AW    (ROT_AW),
      .XFORM_AW  (XFORM_AW),
      .LLR_REC_W (LLR_REC_W),
      .LR_EN     (LR_EN),
      .TREE_AHEAD(TREE_AHEAD)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_reset       (ctl.dp_reset),
      .prep           (prep),
      .rot_busy       (rot_busy),
      .llr_busy       (llr_read),
      .xform_busy     (xform_busy),
      .tree_busy_ahead(tree_busy_ahead),
      .rot_we         (rot_we),
      .rot_addr       (rot_waddr),
      .rot_wdata      (rot_wdata),
      .tree_we        (tree_we),
      .tree_group     (tree_wgroup),
      .tree_addr      (tree_waddr),
      .tree_level     (tree_wlevel),
      .xform_we       (xform_we),
      .xform_addr     (xform_waddr),
      .tinv_we        (tinv_we),
      .tinv_addr      (tinv_waddr),
      .xform_wdata    (xform_wdata),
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
  // The reduction flags are counted when the context is written, once per context.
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
      .NUM_PRB   (NUM_PRB),
      .CTX_W     (CTX_W),
      .ROT_AW    (ROT_AW),
      .XFORM_AW  (XFORM_AW),
      .LR_EN     (LR_EN),
      .TREE_AHEAD(TREE_AHEAD),
      .LLR_BEAT_W(LLR_BEAT_W)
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
      .xform_read     (xform_read),
      .xform_addr     (xform_raddr),
      .llr_beat       (llr_rbeat),
      .llr_entry      (llr_rentry)
  );

  // READBACK
  logic [   PREP_W-1:0] rb_rot_rdata;
  logic [   PREP_W-1:0] rb_xform_rdata;
  logic [   PREP_W-1:0] rb_tinv_rdata;
  logic [         31:0] tree_rb_word   [GROUPS];
  logic [LLR_REC_W-1:0] llr_record;

  tgl_ctx_readback #(
      .NUM_BANKS(NUM_BANKS),
      .NUM_PRB  (NUM_PRB),
      .LR_EN    (LR_EN),
      .CTX_W    (CTX_W),
      .ROT_AW   (ROT_AW),
      .XFORM_AW (XFORM_AW),
      .LLR_REC_W(LLR_REC_W),
      .BANKS    (BANKS)
  ) u_readback (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_reset   (ctl.dp_reset),
      .rb         (rb),
      .query_bank (rb_req_bank),
      .query_prb  (rb_req_prb),
      .query_state(rb_ctx_state),
      .query_owner(rb_ctx_owner),
      .rot_busy   (rot_busy),
      .rot_we     (rot_we),
      .rot_wbank  (rot_waddr[0]),
      .tree_read  (tree_read),
      .tree_we    (tree_we),
      .tree_wgroup(tree_wgroup),
      .llr_read   (llr_read),
      .llr_we     (llr_we),
      .xform_busy (xform_busy),
      .xform_we   (xform_we),
      .xform_wbank(xform_waddr[0]),
      .tinv_we    (tinv_we),
      .rot_issue  (rb_rot_read),
      .tree_issue (rb_tree_read),
      .llr_issue  (rb_llr_read),
      .xform_issue(rb_xform_read),
      .tinv_issue (rb_tinv_read),
      .rot_addr   (rb_rot_addr),
      .ctx        (rb_ctx),
      .xform_addr (rb_xform_addr),
      .word       (rb_word),
      .rot_rdata  (rb_rot_rdata),
      .tree_word  (tree_rb_word),
      .xform_rdata(rb_xform_rdata),
      .tinv_rdata (rb_tinv_rdata),
      .llr_record (llr_record)
  );

  // ROTATION MEMORY
  // Even and odd words sit in separate banks. A load reads them in turn, so a write waits at most
  // one cycle for its bank instead of the whole load. Each bank has its own port register, so no
  // select sits between a register and the macro pins and the address fanout is split.
  logic [PREP_W-1:0] rot_bank_rdata   [BANKS];
  logic              rot_port_read;
  logic              rot_return;
  logic              rot_port_bank;
  logic              rot_return_bank;
  logic [       4:0] rot_port_beat;
  logic [       4:0] rot_return_beat;
  logic              rot_port_entry;
  logic              rot_return_entry;

  assign rb_rot_rdata = rot_bank_rdata[rb_rot_addr[0]];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_rot_bank
    logic                   read_here;
    logic                   write_here;
    logic                   readback_here;
    logic                   en;
    logic                   we;
    logic [ROT_BANK_AW-1:0] addr;
    logic [     PREP_W-1:0] wdata;

    assign read_here = rot_read && rot_raddr[0] == 1'(bank);
    assign write_here = rot_we && rot_waddr[0] == 1'(bank);
    assign readback_here = rb_rot_read && rb_rot_addr[0] == 1'(bank);
    assign rot_busy[bank] = read_here;

    always_ff @(posedge clk) begin
      if (!rst_n || ctl.dp_reset) begin
        en <= 1'b0;
        we <= 1'b0;
      end else begin
        en <= read_here || write_here || readback_here;
        we <= !read_here && write_here;
      end
    end

    always_ff @(posedge clk) begin
      addr <= ROT_BANK_AW'((read_here ? rot_raddr : write_here ? rot_waddr : rb_rot_addr) >> 1);
      if (write_here) wdata <= rot_wdata;
    end

    tgl_ram_sp #(
        .DEPTH(ROT_BANK_DEPTH),
        .WIDTH(PREP_W)
    ) u_rot_mem (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rot_bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      rot_port_read <= 1'b0;
      rot_return    <= 1'b0;
      rot_ld.valid  <= 1'b0;
    end else begin
      rot_port_read <= rot_read;
      rot_return    <= rot_port_read;
      rot_ld.valid  <= rot_return;
    end
  end

  always_ff @(posedge clk) begin
    rot_port_bank    <= rot_raddr[0];
    rot_port_beat    <= rot_rbeat;
    rot_port_entry   <= rot_rentry;
    rot_return_bank  <= rot_port_bank;
    rot_return_beat  <= rot_port_beat;
    rot_return_entry <= rot_port_entry;
    if (rot_return) begin
      rot_ld.beat  <= rot_return_beat;
      rot_ld.entry <= rot_return_entry;
      rot_ld.data  <= rot_bank_rdata[rot_return_bank];
    end
  end

  // TREE MEMORIES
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
    assign rb_read = rb_tree_read && rb_word[7:6] == 2'(group);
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
  logic                              llr_en;
  logic      [$clog2(LLR_DEPTH)-1:0] llr_addr;
  logic      [        LLR_WIDTH-1:0] llr_rdata;
  logic                              llr_return;
  llr_base_t                         llr_base;

  assign llr_en = llr_read || llr_we || rb_llr_read;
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

  assign llr_record = llr_rdata[LLR_REC_W-1:0];
  assign llr_base   = llr_record[BASE_W-1:0];

  if (LLR_WIDTH > LLR_REC_W) begin : g_llr_pad
    logic unused_pad;

    assign unused_pad = ^llr_rdata[LLR_WIDTH-1:LLR_REC_W];
  end

  // TRANSFORM AND INVERSE MEMORIES
  // T is banked like the rotation memory, so a T write waits at most one cycle for a load. Tinv has
  // one bank, which only readback reads.
  logic [PREP_W-1:0] xform_rdata;
  logic              xform_return;
  logic              xform_return_bank;

  if (LR_EN != 0) begin : g_xform
    logic [PREP_W-1:0] bank_rdata[BANKS];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                     read_here;
      logic                     write_here;
      logic                     readback_here;
      logic [XFORM_BANK_AW-1:0] addr;

      assign read_here = xform_read && xform_raddr[0] == 1'(bank);
      assign write_here = xform_we && xform_waddr[0] == 1'(bank);
      assign readback_here = rb_xform_read && rb_xform_addr[0] == 1'(bank);
      assign xform_busy[bank] = read_here;
      assign addr = XFORM_BANK_AW'(
          (read_here ? xform_raddr : write_here ? xform_waddr : rb_xform_addr) >> 1);

      tgl_ram_sp #(
          .DEPTH(XFORM_BANK_DEPTH),
          .WIDTH(PREP_W)
      ) u_xform_mem (
          .clk  (clk),
          .en   (read_here || write_here || readback_here),
          .we   (!read_here && write_here),
          .addr (addr),
          .wdata(xform_wdata),
          .rdata(bank_rdata[bank])
      );
    end

    assign xform_rdata = bank_rdata[xform_return_bank];
    assign rb_xform_rdata = bank_rdata[rb_xform_addr[0]];

    logic [TINV_AW-1:0] tinv_addr;

    assign tinv_addr = TINV_AW'(tinv_we ? tinv_waddr : rb_xform_addr);

    tgl_ram_sp #(
        .DEPTH(TINV_DEPTH),
        .WIDTH(PREP_W)
    ) u_tinv_mem (
        .clk  (clk),
        .en   (tinv_we || rb_tinv_read),
        .we   (tinv_we),
        .addr (tinv_addr),
        .wdata(xform_wdata),
        .rdata(rb_tinv_rdata)
    );
  end else begin : g_no_xform
    logic unused_xform;

    assign xform_rdata = '0;
    assign rb_xform_rdata = '0;
    assign rb_tinv_rdata = '0;
    assign xform_busy = '0;
    assign unused_xform = xform_we ^ (^xform_waddr) ^ (^xform_wdata) ^ (^xform_raddr) ^
        (^rb_xform_addr) ^ rb_xform_read ^ xform_return_bank ^ tinv_we ^ (^tinv_waddr) ^
        rb_tinv_read;
  end

  // LLR LOADS
  logic [LLR_BEAT_W-1:0] llr_return_beat;
  logic                  llr_return_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.dp_reset) begin
      llr_return   <= 1'b0;
      xform_return <= 1'b0;
      llr_ld.valid <= 1'b0;
    end else begin
      llr_return   <= llr_read;
      xform_return <= xform_read;
      llr_ld.valid <= llr_return || xform_return;
    end
  end

  always_ff @(posedge clk) begin
    llr_return_beat   <= llr_rbeat;
    xform_return_bank <= xform_raddr[0];
    llr_return_entry  <= llr_rentry;
    if (llr_return || xform_return) begin
      llr_ld.beat  <= llr_return_beat;
      llr_ld.entry <= llr_return_entry;
      llr_ld.data  <= xform_return ? xform_rdata : PREP_W'(llr_base);
    end
  end

endmodule
