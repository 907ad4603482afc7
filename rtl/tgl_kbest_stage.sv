// One level of the K-best tree search: child scoring, K-way merge and center updates.
module tgl_kbest_stage
  import tgl_pkg::*;
  import tgl_kbest_pkg::*;
#(
    parameter int LEVEL   = 15,
    parameter bit ROOT    = 1'b0,
    parameter int PARENTS = MAX_K  // parent lists per bank below the root
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    // root input, the initial centers of one RE
    input logic in_center_valid,
    input centers_t in_center,
    // inner input, the survivors of the level above
    input kb_path_t in_path,
    input centers_t in_late,  // centers below the next level, two cycles after their path
    input re_sb_t in_sb,  // with the first slot
    // context loads
    input logic ld_valid,
    input logic ld_entry,
    input kb_level_t ld_data,
    input logic below_valid,
    input logic below_entry,
    input kb_bounds_t below_data,
    // survivors
    output kb_path_t out_path,
    output centers_t out_late,
    output re_sb_t out_sb
);

  // TIMING
  // The first survivor is selected MERGE_START cycles after the first parent enters the core, when
  // the first child of the last parent has its metric.
  localparam int PREP_LAT = ROOT ? 1 : 0;
  localparam int MERGE_START = ROOT ? KB_ROOT_LAT - PREP_LAT - 1 : KB_STAGE_LAT - 1;
  localparam int DEPTH = 5;  // parent pipeline after arrival
  localparam bit HAS_NEXT = LEVEL >= 1;
  localparam bit HAS_AFTER = LEVEL >= 2;
  localparam int NEXT_LEVEL = HAS_NEXT ? LEVEL - 1 : 0;
  localparam int AFTER_LEVEL = HAS_AFTER ? LEVEL - 2 : 0;
  localparam int LOW_LEVELS = (LEVEL >= 3) ? LEVEL - 2 : 0;  // centers updated after selection
  localparam int LISTS = ROOT ? 1 : PARENTS;

  if (PARENTS < 1 || PARENTS > MAX_K) begin : g_parents_error
    $error("tgl_kbest_stage: %0d parent lists, expected 1 to %0d", PARENTS, MAX_K);
  end

  logic reset;
  assign reset = !rst_n || dp_reset;

  // CACHE
  kb_level_t  cache_level[2];
  kb_bounds_t cache_below[2];

  tgl_kbest_cache #(
      .LEVEL(LEVEL)
  ) u_cache (
      .clk       (clk),
      .ld_valid  (ld_valid),
      .ld_entry  (ld_entry),
      .ld_data   (ld_data),
      .next_valid(below_valid),
      .next_entry(below_entry),
      .next_data (below_data),
      .level     (cache_level),
      .below     (cache_below)
  );

  // Levels at or above 2L read as the single child z = 0 with no cost and no center change.
  function automatic kb_bounds_t own_bounds(input logic [Z_W-1:0] zmin, input logic [Z_W-1:0] zmax,
                                            input logic active);
    kb_bounds_t bounds;
    bounds.zmin = zmin;
    bounds.zmax = zmax;
    return active ? bounds : '0;
  endfunction

  function automatic kb_bounds_t next_bounds(input kb_bounds_t below, input logic active_next);
    return active_next ? below : '0;
  endfunction

  function automatic logic [DATA_W-1:0] gate(input logic [DATA_W-1:0] value, input logic active);
    return active ? value : '0;
  endfunction

  function automatic logic level_active(input logic [LAYER_W-1:0] layers, input int level);
    return level < 2 * int'(layers);
  endfunction

  // RE TAG
  logic             arrive;
  logic [SEQ_W-1:0] seq_count;
  logic [SEQ_W-1:0] arrive_seq;

  assign arrive = ROOT ? in_center_valid : in_path.start;
  assign arrive_seq = seq_count + 1'b1;

  always_ff @(posedge clk) begin
    if (reset) seq_count <= '0;
    else if (arrive) seq_count <= arrive_seq;
  end

  // CORE INPUT
  kb_path_t             core_path;
  centers_t             core_late;
  re_sb_t               core_sb;
  logic     [SEQ_W-1:0] core_seq;

  if (ROOT) begin : g_root
    kb_first_t             root_first;
    logic                  root_valid;
    centers_t              root_center;
    re_sb_t                root_sb;
    logic      [SEQ_W-1:0] root_seq;
    kb_first_t             root_first_q;

    assign root_first = first_children(
        in_center[LEVEL],
        own_bounds(
            cache_level[in_sb.entry].zmin,
            cache_level[in_sb.entry].zmax,
            level_active(
                in_sb.layers, LEVEL))
    );

    always_ff @(posedge clk) begin
      if (reset) root_valid <= 1'b0;
      else root_valid <= in_center_valid;
    end

    // The centers stay in this register until the lower ones are read two cycles later.
    always_ff @(posedge clk) begin
      if (in_center_valid) begin
        root_center <= in_center;
        root_sb <= in_sb;
        root_seq <= arrive_seq;
        root_first_q <= root_first;
      end
    end

    always_comb begin
      core_path = '0;
      core_path.start = root_valid;
      core_path.valid = root_valid;
      core_path.c_own = root_center[LEVEL];
      core_path.c_next = root_center[NEXT_LEVEL];
      core_path.first_valid = root_first_q.valid[0];
      core_path.first_z = root_first_q.z[0];
      core_path.first_offset = root_first_q.offset[0];
    end

    assign core_late = root_center;
    assign core_sb   = root_sb;
    assign core_seq  = root_seq;

    logic unused_inner;
    assign unused_inner = ^{in_path, in_late};
  end else begin : g_inner
    assign core_path = in_path;
    assign core_late = in_late;
    assign core_sb   = in_sb;
    assign core_seq  = arrive_seq;

    logic unused_root;
    assign unused_root = ^{in_center_valid, in_center};
  end

  // WINDOW
  logic                      window_busy;
  logic     [SLOT_IDX_W-1:0] window_slot;
  kb_step_t                  held;

  always_ff @(posedge clk) begin
    if (reset) begin
      window_busy <= 1'b0;
      window_slot <= '0;
    end else if (core_path.start) begin
      window_busy <= 1'b1;
      window_slot <= SLOT_IDX_W'(1);
    end else if (window_busy) begin
      window_busy <= window_slot != SLOT_IDX_W'(MAX_K - 1);
      window_slot <= window_slot + 1'b1;
    end
  end

  // PARENT PIPELINE
  kb_step_t step[DEPTH+1];

  always_comb begin
    step[0] = held;
    step[0].win = core_path.start || window_busy;
    step[0].slot = core_path.start ? '0 : window_slot;
    if (core_path.start) begin
      step[0].seq = core_seq;
      step[0].entry = core_sb.entry;
      step[0].k = core_sb.k;
      step[0].active = level_active(core_sb.layers, LEVEL);
      step[0].active_next = HAS_NEXT && level_active(core_sb.layers, NEXT_LEVEL);
    end
    step[0].valid = core_path.valid && step[0].win;
    step[0].metric = core_path.metric;
    step[0].z = core_path.z;
    step[0].c_own = core_path.c_own;
    step[0].c_next = core_path.c_next;
    step[0].c_after = '0;
  end

  always_ff @(posedge clk) begin
    if (reset) held <= '0;
    else if (core_path.start) held <= step[0];
  end

  for (genvar d = 1; d <= DEPTH; d++) begin : g_step
    kb_step_t next;

    always_comb begin
      next = step[d-1];
      if (d == 3) next.c_after = HAS_AFTER ? core_late[AFTER_LEVEL] : '0;
    end

    always_ff @(posedge clk) begin
      step[d] <= next;
      if (reset) begin
        step[d].win   <= 1'b0;
        step[d].valid <= 1'b0;
      end
    end
  end

  // FIRST CHILDREN FROM THE CENTER
  kb_first_t                      first_now;
  kb_first_t                      first;
  logic      [FIRST_CHILDREN-1:0] first_valid;

  assign first_now = first_children(
      step[0].c_own,
      own_bounds(
          cache_level[step[0].entry].zmin, cache_level[step[0].entry].zmax, step[0].active)
  );

  always_ff @(posedge clk) begin
    for (int j = 0; j < FIRST_CHILDREN; j++) begin
      if (reset) first_valid[j] <= 1'b0;
      else first_valid[j] <= first_now.valid[j] && step[0].valid && (j < int'(step[0].k));
    end
  end

  always_ff @(posedge clk) first <= first_now;

  // LATER CHILDREN
  logic [MAX_K-1:0]               later_valid;
  logic [MAX_K-1:0][     Z_W-1:0] later_z;
  logic [MAX_K-1:0][OFFSET_W-1:0] later_offset;

  tgl_kbest_enum u_enum (
      .clk(clk),
      .center(step[0].c_own),
      .bounds(own_bounds(
          cache_level[step[0].entry].zmin, cache_level[step[0].entry].zmax, step[0].active
      )),
      .valid(later_valid),
      .z(later_z),
      .offset(later_offset)
  );

  // CHILD SCORING
  // Child 0 starts on arrival from the first child that the parent brought along, children 1 and 2
  // one cycle later, and the others three cycles later.
  logic      [MAX_K-1:0] child_valid;
  kb_child_t             child       [MAX_K];
  kb_step_t              child_tag   [MAX_K];

  for (genvar k = 0; k < MAX_K; k++) begin : g_child
    localparam int START = (k == 0) ? 0 : ((k < FIRST_CHILDREN) ? 1 : 3);
    logic                in_valid;
    logic [     Z_W-1:0] in_z;
    logic [OFFSET_W-1:0] in_offset;
    logic [  DATA_W-1:0] center_after;

    if (k == 0) begin : g_carried
      assign in_valid = step[0].valid && core_path.first_valid;
      assign in_z = core_path.first_z;
      assign in_offset = core_path.first_offset;
      assign center_after = HAS_AFTER ? core_late[AFTER_LEVEL] : '0;
    end else if (k < FIRST_CHILDREN) begin : g_first
      assign in_valid = first_valid[k];
      assign in_z = first.z[k];
      assign in_offset = first.offset[k];
      assign center_after = step[START+2].c_after;
    end else begin : g_later
      assign in_valid = later_valid[k] && step[START].valid && (k < int'(step[START].k));
      assign in_z = later_z[k];
      assign in_offset = later_offset[k];
      assign center_after = step[START+2].c_after;
    end

    // Column and scale operands are read one step ahead and reach the multipliers from flops. The
    // first child has no step ahead of it, so its products are formed for both entries.
    logic       [       1:0][DATA_W-1:0] nr_next;
    logic       [       1:0][DATA_W-1:0] nr_after;
    logic       [DATA_W-1:0]             r2;
    kb_bounds_t                          bounds_next;

    if (START == 0) begin : g_both_entries
      for (genvar e = 0; e < 2; e++) begin : g_entry
        assign nr_next[e]  = HAS_NEXT ? cache_level[e].column[NEXT_LEVEL] : '0;
        assign nr_after[e] = HAS_AFTER ? cache_level[e].column[AFTER_LEVEL] : '0;
      end
    end else begin : g_ahead
      always_ff @(posedge clk) begin
        nr_next[0] <= HAS_NEXT ? gate(
            cache_level[step[START-1].entry].column[NEXT_LEVEL], step[START-1].active
        ) : '0;
        nr_after[0] <= HAS_AFTER ? gate(
            cache_level[step[START-1].entry].column[AFTER_LEVEL], step[START-1].active
        ) : '0;
      end
      assign nr_next[1]  = '0;
      assign nr_after[1] = '0;
    end

    always_ff @(posedge clk) begin
      r2 <= gate(cache_level[step[START].entry].r2, step[START].active);
    end

    assign bounds_next = next_bounds(cache_below[step[START+2].entry], step[START+2].active_next);

    tgl_kbest_child #(
        .BOTH_ENTRIES(START == 0)
    ) u_child (
        .clk(clk),
        .reset(reset),
        .in_valid(in_valid),
        .in_z(in_z),
        .in_offset(in_offset),
        .in_fraction(step[START].c_own[CTR_FRAC-1:0]),
        .nr_next(nr_next),
        .nr_after(nr_after),
        .entry(step[START].entry),
        .active(step[START].active),
        .r2(r2),
        .center_next(step[START+1].c_next),
        .parent_metric(step[START+2].metric),
        .center_after(center_after),
        .bounds_next(bounds_next),
        .out_valid(child_valid[k]),
        .out_metric(child[k].metric),
        .out_z(child[k].z),
        .out_center_next(child[k].c_next),
        .out_center_after(child[k].c_after),
        .out_first_valid(child[k].first_valid),
        .out_first_z(child[k].first_z),
        .out_first_offset(child[k].first_offset)
    );

    assign child_tag[k] = step[START+2];
  end

  // CHILD STORAGE
  // One list per parent slot and bank. An RE reads its lists until cycle 17, and the next RE of
  // the same bank writes them from cycle 18 on.
  logic      [SLOT_IDX_W-1:0] head_slot [MAX_K];
  logic                       head_end  [MAX_K];
  kb_child_t                  list_head [    2] [MAX_K];
  logic                       list_valid[    2] [MAX_K];
  zvec_t                      list_z    [    2] [MAX_K];
  centers_t                   list_low  [    2] [MAX_K];
  re_sb_t                     store_sb  [    2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar p = 0; p < MAX_K; p++) begin : g_list
      // The root has a single parent, so its other lists are left out.
      if (p >= LISTS) begin : g_absent
        assign list_head[b][p]  = '0;
        assign list_valid[b][p] = 1'b0;
        assign list_z[b][p]     = '0;
        assign list_low[b][p]   = '0;
      end else begin : g_present
        kb_child_t             children[MAX_K];
        logic      [MAX_K-1:0] valid;
        zvec_t                 z;
        centers_t              low;

        always_ff @(posedge clk) begin
          for (int k = 0; k < MAX_K; k++) begin
            if (child_tag[k].win && child_tag[k].seq[0] == 1'(b) && child_tag[k].slot == SLOT_IDX_W'(p)) begin
              children[k] <= child[k];
              valid[k] <= child_valid[k];
            end
          end
          if (reset) valid <= '0;
        end

        always_ff @(posedge clk) begin
          if (step[2].win && step[2].seq[0] == 1'(b) && step[2].slot == SLOT_IDX_W'(p)) begin
            z   <= step[2].z;
            low <= core_late;
          end
        end

        assign list_head[b][p] = children[head_slot[p]];
        assign list_valid[b][p] = !head_end[p] && valid[head_slot[p]];
        assign list_z[b][p] = z;
        assign list_low[b][p] = low;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (core_path.start) store_sb[core_seq[0]] <= core_sb;
  end

  // MERGE START
  typedef struct packed {
    logic             start;
    logic [SEQ_W-1:0] seq;
    logic             entry;
    logic [K_W-1:0]   k;
    logic             active;
  } merge_tag_t;

  merge_tag_t delay_line[MERGE_START];
  merge_tag_t delayed;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int i = 0; i < MERGE_START; i++) delay_line[i] <= '0;
    end else begin
      delay_line[0] <= '{
          start: core_path.start,
          seq: step[0].seq,
          entry: step[0].entry,
          k: step[0].k,
          active: step[0].active
      };
      for (int i = 1; i < MERGE_START; i++) delay_line[i] <= delay_line[i-1];
    end
  end

  assign delayed = delay_line[MERGE_START-1];

  // MERGE
  logic                         merge_busy;
  logic       [ SLOT_IDX_W-1:0] merge_count;
  merge_tag_t                   merge_held;
  logic       [CHILD_IDX_W-1:0] head_index  [MAX_K];

  logic                         select;
  logic       [ SLOT_IDX_W-1:0] select_rank;
  merge_tag_t                   select_tag;
  logic                         bank;

  assign select = delayed.start || merge_busy;
  assign select_rank = delayed.start ? '0 : merge_count;
  assign select_tag = delayed.start ? delayed : merge_held;
  assign bank = select_tag.seq[0];

  always_ff @(posedge clk) begin
    if (reset) begin
      merge_busy  <= 1'b0;
      merge_count <= '0;
      merge_held  <= '0;
    end else if (delayed.start) begin
      merge_busy  <= 1'b1;
      merge_count <= SLOT_IDX_W'(1);
      merge_held  <= delayed;
    end else if (merge_busy) begin
      merge_busy  <= merge_count != SLOT_IDX_W'(MAX_K - 1);
      merge_count <= merge_count + 1'b1;
    end
  end

  // HEADS
  always_comb begin
    for (int p = 0; p < MAX_K; p++) begin
      head_slot[p] = head_index[p][SLOT_IDX_W-1:0];
      head_end[p]  = head_index[p][SLOT_IDX_W];
    end
  end

  logic      [MAX_K-1:0] head_valid;
  metric_t               head_metric[MAX_K];
  kb_child_t             head_child [MAX_K];

  always_comb begin
    for (int p = 0; p < MAX_K; p++) begin
      head_child[p]  = list_head[bank][p];
      head_metric[p] = head_child[p].metric;
      head_valid[p]  = list_valid[bank][p];
    end
  end

  // COMPARISON MATRIX
  // Each head is compared with every other head in parallel, so popping a head and finding the
  // next minimum close in one cycle. Equal metrics go to the lower parent rank.
  logic [MAX_K-1:0][MAX_K-1:0] beats;
  logic [MAX_K-1:0]            winner;
  logic                        take;

  always_comb begin
    for (int p = 0; p < MAX_K; p++) begin
      for (int q = 0; q < MAX_K; q++) begin
        if (p == q) beats[p][q] = 1'b1;
        else if (p < q)
          beats[p][q] = head_valid[p] && (!head_valid[q] || head_metric[p] <= head_metric[q]);
        else beats[p][q] = head_valid[p] && (!head_valid[q] || head_metric[p] < head_metric[q]);
      end
      winner[p] = &beats[p];
    end
  end

  assign take = select && (|head_valid) && (int'(select_rank) < int'(select_tag.k));

  always_ff @(posedge clk) begin
    for (int p = 0; p < MAX_K; p++) begin
      if (reset) head_index[p] <= '0;
      else if (select && select_rank == SLOT_IDX_W'(MAX_K - 1)) head_index[p] <= '0;
      else if (take && winner[p]) head_index[p] <= head_index[p] + 1'b1;
    end
  end

  // SURVIVOR
  kb_child_t   chosen;
  zvec_t    chosen_z;
  centers_t chosen_low;

  always_comb begin
    chosen = '0;
    chosen_z = '0;
    chosen_low = '0;
    for (int p = 0; p < MAX_K; p++) begin
      if (winner[p]) begin
        chosen = chosen | head_child[p];
        chosen_z = chosen_z | list_z[bank][p];
        chosen_low = chosen_low | list_low[bank][p];
      end
    end
    chosen_z[LEVEL] = chosen.z;
  end

  always_ff @(posedge clk) begin
    out_path.start <= delayed.start;
    out_path.valid <= take;
    out_path.metric <= chosen.metric;
    out_path.z <= chosen_z;
    out_path.c_own <= chosen.c_next;
    out_path.c_next <= chosen.c_after;
    out_path.first_valid <= chosen.first_valid;
    out_path.first_z <= chosen.first_z;
    out_path.first_offset <= chosen.first_offset;
    if (delayed.start) out_sb <= store_sb[bank];
    if (reset) begin
      out_path.start <= 1'b0;
      out_path.valid <= 1'b0;
    end
  end

  // LOWER CENTERS
  // Levels below the next two are updated after selection and follow their path by two cycles.
  if (LOW_LEVELS > 0) begin : g_low
    logic     [       Z_W-1:0]              post_z;
    centers_t                               post_low;
    logic     [LOW_LEVELS-1:0][ DATA_W-1:0] post_column;
    logic     [LOW_LEVELS-1:0][NPROD_W-1:0] product;
    logic     [LOW_LEVELS-1:0][ DATA_W-1:0] product_center;

    always_ff @(posedge clk) begin
      post_z   <= chosen.z;
      post_low <= chosen_low;
      for (int j = 0; j < LOW_LEVELS; j++) begin
        post_column[j] <= gate(cache_level[select_tag.entry].column[j], select_tag.active);
      end
    end

    always_ff @(posedge clk) begin
      for (int j = 0; j < LOW_LEVELS; j++) begin
        product[j] <= NPROD_W'(signed'(post_column[j])) * NPROD_W'(signed'(post_z))
            + NPROD_W'(1 << (NSHIFT - 1));
        product_center[j] <= post_low[j];
      end
    end

    always_ff @(posedge clk) begin
      out_late <= '0;
      for (int j = 0; j < LOW_LEVELS; j++) begin
        out_late[j] <= center_update(product_center[j], product[j]);
      end
    end
  end else begin : g_no_low
    assign out_late = '0;

    logic unused_low;
    assign unused_low = ^{chosen_low, select_tag.entry, select_tag.active};
  end

  // UNUSED
  logic unused;
  assign unused = ^{first.valid, first_valid[0], later_valid[FIRST_CHILDREN-1:0], later_z[FIRST_CHILDREN-1:0],
                    later_offset[FIRST_CHILDREN-1:0], select_tag.start};

endmodule
