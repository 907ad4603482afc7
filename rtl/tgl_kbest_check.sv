// Bound checker of one tree stage: enumeration, metrics, survivor selection, latency and cache reads.
module tgl_kbest_check
  import tgl_pkg::*;
  import tgl_kbest_pkg::*;
#(
    parameter int LEVEL = 15,
    parameter bit ROOT  = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic arrive,
    input logic [SEQ_W-1:0] arrive_seq,
    input logic arrive_entry,
    input logic [K_W-1:0] arrive_k,
    input logic [LAYER_W-1:0] arrive_layers,
    input logic carried_valid,  // first child brought along by the parent
    input logic [Z_W-1:0] carried_z,
    input logic [OFFSET_W-1:0] carried_offset,
    input kb_first_t first_now,
    input kb_step_t step[6],
    input kb_step_t child_tag[MAX_K],
    input logic [MAX_K-1:0] child_valid,
    input kb_child_t child[MAX_K],
    input logic select,
    input logic [SEQ_W-1:0] select_seq,
    input logic select_entry,
    input logic out_start,
    input logic out_valid,
    input metric_t out_metric,
    input zvec_t out_z,
    input logic ld_valid,
    input logic ld_entry,
    input kb_level_t ld_data,
    input logic below_valid,
    input logic below_entry
);

  localparam int LAT = ROOT ? KB_ROOT_LAT : KB_STAGE_LAT;
  localparam int READ_WINDOW = 24;  // cycles after arrival in which a stage may read its cache
  localparam int TAGS = 1 << SEQ_W;
  localparam int SPACING = 2 * RE_CYCLES;

  logic checker_reset;
  assign checker_reset = !rst_n || dp_reset;

  // LATENCY AND SPACING
  logic [LAT-1:0] arrived;

  always_ff @(posedge clk) begin
    if (checker_reset) arrived <= '0;
    else arrived <= {arrived[LAT-2:0], arrive};
  end

  first_survivor :
  assert property (@(posedge clk) disable iff (checker_reset) out_start == arrived[LAT-1])
  else $error("level %0d: first survivor not %0d cycles after the first parent", LEVEL, LAT);

  re_spacing :
  assert property (@(posedge clk) disable iff (checker_reset) arrive |=> !arrive [* (SPACING - 1)])
  else $error("level %0d: two REs less than %0d cycles apart in one lane", LEVEL, SPACING);

  // RE RECORDS
  int                       now;
  int                       arrival      [TAGS];
  logic                     entry_of     [TAGS];
  int                       k_of         [TAGS];
  logic                     active_of    [TAGS];
  logic                     parent_valid [TAGS] [MAX_K];
  metric_t                  parent_metric[TAGS] [MAX_K];
  zvec_t                    parent_z     [TAGS] [MAX_K];
  logic        [DATA_W-1:0] parent_center[TAGS] [MAX_K];
  logic                     kid_valid    [TAGS] [MAX_K] [MAX_K];
  metric_t                  kid_metric   [TAGS] [MAX_K] [MAX_K];
  logic signed [   Z_W-1:0] kid_z        [TAGS] [MAX_K] [MAX_K];
  logic        [ SEQ_W-1:0] order        [   $];

  // Shadow of the own level, written on the same loads as the cache
  kb_level_t                shadow       [   2];

  always_ff @(posedge clk) begin
    if (ld_valid) shadow[ld_entry] <= ld_data;
  end

  function automatic logic window_open(input logic entry);
    for (int t = 0; t < TAGS; t++) begin
      if (entry_of[t] == entry && arrival[t] >= 0 && now - arrival[t] <= READ_WINDOW) return 1'b1;
    end
    return 1'b0;
  endfunction

  // CACHE READ WINDOW
  // Every pipeline step that reads the cache carries the tag of its RE. The read must fall inside
  // that RE's window and use its entry. The first child multiplies the columns of both entries and
  // keeps the product of its own entry, which is the read counted here.
  task automatic check_read(input string site, input logic [SEQ_W-1:0] seq, input logic entry);
    int age;
    age = now - arrival[seq];
    if (arrival[seq] < 0 || age < 0 || age > READ_WINDOW)
      $error("level %0d: %s reads the cache %0d cycles after its RE arrived", LEVEL, site, age);
    if (entry != entry_of[seq])
      $error("level %0d: %s reads entry %0d of another RE", LEVEL, site, entry);
  endtask

  // ENUMERATION AND METRIC OF ONE CHILD
  function automatic logic precedes(input logic signed [DATA_W-1:0] center, input int a,
                                    input int b);
    int distance_a;
    int distance_b;
    distance_a = int'(center) - a * 256;
    distance_b = int'(center) - b * 256;
    distance_a = (distance_a < 0) ? -distance_a : distance_a;
    distance_b = (distance_b < 0) ? -distance_b : distance_b;
    return (distance_a < distance_b) || (distance_a == distance_b && a > b);
  endfunction

  task automatic check_child(input logic [SEQ_W-1:0] seq, input int slot, input int k);
    int                       zmin;
    int                       zmax;
    int                       r2;
    int                       rank;
    int                       expect_count;
    logic signed [DATA_W-1:0] center;
    longint                   error;
    longint                   square;
    longint                   increment;
    longint                   metric;

    zmin = active_of[seq] ? int'(signed'(shadow[entry_of[seq]].zmin)) : 0;
    zmax = active_of[seq] ? int'(signed'(shadow[entry_of[seq]].zmax)) : 0;
    r2 = active_of[seq] ? int'(shadow[entry_of[seq]].r2) : 0;
    center = signed'(parent_center[seq][slot]);
    expect_count = (zmax >= zmin) ? zmax - zmin + 1 : 0;
    expect_count = (expect_count < k_of[seq]) ? expect_count : k_of[seq];
    if (!parent_valid[seq][slot]) expect_count = 0;

    if (kid_valid[seq][slot][k] != (k < expect_count)) begin
      $error("level %0d: child %0d of parent %0d valid %0d, expected %0d children", LEVEL, k, slot,
             kid_valid[seq][slot][k], expect_count);
    end else if (kid_valid[seq][slot][k]) begin
      rank = 0;
      for (int v = zmin; v <= zmax; v++) begin
        if (precedes(center, v, int'(kid_z[seq][slot][k]))) rank++;
      end
      if (int'(kid_z[seq][slot][k]) < zmin || int'(kid_z[seq][slot][k]) > zmax || rank != k)
        $error(
            "level %0d: child %0d of parent %0d is z = %0d, whose place in the order is %0d",
            LEVEL,
            k,
            slot,
            kid_z[seq][slot][k],
            rank
        );
      error = longint'(center) - longint'(kid_z[seq][slot][k]) * 256;
      square = (error * error) >>> CTR_FRAC;
      square = (square > 64'(2 ** METRIC_W - 1)) ? 64'(2 ** METRIC_W - 1) : square;
      increment = (longint'(r2) * square) >>> 10;
      increment = (increment > 64'(2 ** METRIC_W - 1)) ? 64'(2 ** METRIC_W - 1) : increment;
      metric = longint'(parent_metric[seq][slot]) + increment;
      metric = (metric > 64'(2 ** METRIC_W - 1)) ? 64'(2 ** METRIC_W - 1) : metric;
      if (longint'(kid_metric[seq][slot][k]) != metric)
        $error(
            "level %0d: child %0d of parent %0d has metric %h, expected %h",
            LEVEL,
            k,
            slot,
            kid_metric[seq][slot][k],
            metric
        );
    end
  endtask

  // SURVIVORS
  // The expected list is found by repeated minimum search over the recorded children, apart from
  // the merge's comparison matrix.
  logic    [SEQ_W-1:0] out_seq;
  int                  out_rank;
  logic                got_valid [MAX_K];
  metric_t             got_metric[MAX_K];
  zvec_t               got_z     [MAX_K];

  task automatic check_list(input logic [SEQ_W-1:0] seq);
    logic taken[MAX_K][MAX_K];
    int best_slot;
    int best_kid;
    zvec_t expect_z;

    for (int p = 0; p < MAX_K; p++) for (int c = 0; c < MAX_K; c++) taken[p][c] = 1'b0;
    for (int i = 0; i < MAX_K; i++) begin
      best_slot = -1;
      best_kid  = -1;
      if (i < k_of[seq]) begin
        for (int p = 0; p < MAX_K; p++) begin
          for (int c = 0; c < MAX_K; c++) begin
            if (kid_valid[seq][p][c] && !taken[p][c]) begin
              if (best_slot < 0 || kid_metric[seq][p][c] < kid_metric[seq][best_slot][best_kid]) begin
                best_slot = p;
                best_kid  = c;
              end
            end
          end
        end
      end
      if (best_slot < 0) begin
        if (got_valid[i]) $error("level %0d: survivor %0d is valid beyond the list", LEVEL, i);
      end else begin
        taken[best_slot][best_kid] = 1'b1;
        expect_z = parent_z[seq][best_slot];
        expect_z[LEVEL] = kid_z[seq][best_slot][best_kid];
        if (!got_valid[i] || got_metric[i] != kid_metric[seq][best_slot][best_kid] || got_z[i] != expect_z)
          $error(
              "level %0d: survivor %0d is %0d/%h/%h, expected child %0d of parent %0d (%h/%h)",
              LEVEL,
              i,
              got_valid[i],
              got_metric[i],
              got_z[i],
              best_kid,
              best_slot,
              kid_metric[seq][best_slot][best_kid],
              expect_z
          );
      end
      if (i > 0 && got_valid[i] && (!got_valid[i-1] || got_metric[i] < got_metric[i-1]))
        $error("level %0d: survivor %0d out of order", LEVEL, i);
    end
  endtask

  // RECORDING
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (checker_reset) begin
      now = 0;
      order.delete();
      out_rank = MAX_K;
      for (int t = 0; t < TAGS; t++) arrival[t] = -1;
    end else begin
      now++;

      if (arrive) begin
        arrival[arrive_seq] = now;
        entry_of[arrive_seq] = arrive_entry;
        k_of[arrive_seq] = int'(arrive_k);
        active_of[arrive_seq] = LEVEL < 2 * int'(arrive_layers);
        order.push_back(arrive_seq);
      end

      // reads
      if (ROOT && arrive) check_read("root preparation", arrive_seq, arrive_entry);
      for (int d = 0; d < 6; d++) begin
        if (step[d].win && d != 4)
          check_read($sformatf("parent step %0d", d), step[d].seq, step[d].entry);
      end
      if (select && LEVEL >= 3) check_read("center update", select_seq, select_entry);

      // loads into a window that is still open
      if (ld_valid && window_open(ld_entry))
        $error("level %0d: load into entry %0d while an RE may still read it", LEVEL, ld_entry);
      if (LEVEL > 0 && below_valid && window_open(below_entry))
        $error(
            "level %0d: load of the level below into entry %0d during a read window",
            LEVEL,
            below_entry
        );

      // parents
      if (step[0].win) begin
        parent_valid[step[0].seq][step[0].slot] = step[0].valid;
        parent_metric[step[0].seq][step[0].slot] = step[0].metric;
        parent_z[step[0].seq][step[0].slot] = step[0].z;
        parent_center[step[0].seq][step[0].slot] = step[0].c_own;
      end
      if (step[0].valid && first_now.valid[0] != carried_valid)
        $error("level %0d: first child validity brought along differs from the center", LEVEL);
      else if (step[0].valid && first_now.valid[0] &&
               (first_now.z[0] != carried_z || first_now.offset[0] != carried_offset))
        $error("level %0d: first child brought along differs from the center", LEVEL);

      // children
      for (int k = 0; k < MAX_K; k++) begin
        if (child_tag[k].win) begin
          kid_valid[child_tag[k].seq][child_tag[k].slot][k] = child_valid[k];
          kid_metric[child_tag[k].seq][child_tag[k].slot][k] = child[k].metric;
          kid_z[child_tag[k].seq][child_tag[k].slot][k] = signed'(child[k].z);
          check_child(child_tag[k].seq, int'(child_tag[k].slot), k);
        end
      end

      // survivors
      if (out_start) begin
        if (order.size() == 0) begin
          $error("level %0d: survivors of no RE", LEVEL);
        end else begin
          out_seq = order.pop_front();
        end
        out_rank = 0;
      end
      if (out_rank < MAX_K) begin
        got_valid[out_rank] = out_valid;
        got_metric[out_rank] = out_metric;
        got_z[out_rank] = out_z;
        out_rank++;
        if (out_rank == MAX_K) check_list(out_seq);
      end
    end
  end
  // verilator lint_on BLKSEQ

endmodule

bind tgl_kbest_stage tgl_kbest_check #(
    .LEVEL(LEVEL),
    .ROOT (ROOT)
) u_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_reset      (dp_reset),
    .arrive        (arrive),
    .arrive_seq    (arrive_seq),
    .arrive_entry  (in_sb.entry),
    .arrive_k      (in_sb.k),
    .arrive_layers (in_sb.layers),
    .carried_valid (core_path.first_valid),
    .carried_z     (core_path.first_z),
    .carried_offset(core_path.first_offset),
    .first_now     (first_now),
    .step          (step),
    .child_tag     (child_tag),
    .child_valid   (child_valid),
    .child         (child),
    .select        (select),
    .select_seq    (select_tag.seq),
    .select_entry  (select_tag.entry),
    .out_start     (out_path.start),
    .out_valid     (out_path.valid),
    .out_metric    (out_path.metric),
    .out_z         (out_path.z),
    .ld_valid      (ld_valid),
    .ld_entry      (ld_entry),
    .ld_data       (ld_data),
    .below_valid   (below_valid),
    .below_entry   (below_entry)
);
