// Miter of the QR array with and without a fault, both out of one reset, with the boundary directions cut.
module tgl_qrd_miter
  import tgl_pkg::*;
  import tgl_qrd_sched_pkg::*;
  import tgl_qrd_pkg::*;
#(
    localparam int FIRST_DIR_W  = 2 * (FIRST_STAGES - 1),
    localparam int SECOND_DIR_W = 2 * (SECOND_STAGES - 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            mat_valid,
    input logic                            mat_last,
    input logic     [           3:0]       mat_row_index,
    input mat_hdr_t                        mat_hdr,
    input logic     [MAX_LAYERS-1:0][31:0] mat_row,
    input logic                            prep_ready,

    // DIRECTIONS OF THE BOUNDARY
    // An operation with a valid token computes the same directions in both copies, so it takes the
    // shared value. Any other operation takes a value of its own in each copy.
    input logic                    negate_shared,
    input logic                    negate_gold,
    input logic                    negate_gate,
    input logic [ FIRST_DIR_W-1:0] first_shared,
    input logic [ FIRST_DIR_W-1:0] first_gold,
    input logic [ FIRST_DIR_W-1:0] first_gate,
    input logic                    first_last_shared,
    input logic                    first_last_gold,
    input logic                    first_last_gate,
    input logic [SECOND_DIR_W-1:0] second_shared,
    input logic [SECOND_DIR_W-1:0] second_gold,
    input logic [SECOND_DIR_W-1:0] second_gate,
    input logic                    second_last_shared,
    input logic                    second_last_gold,
    input logic                    second_last_gate
);

  localparam int TAG_W = $bits(op_tag_t);
  localparam int UNIT_TAGS_W = CELL_LATENCY * TAG_W;
  localparam int UNIT_DIRS_W = 2 * CELL_LATENCY;
  localparam int BOUNDARY_DEPTH = FIRST_STAGES + SECOND_STAGES;

  // BOUNDARY TAG VALIDITY
  // Position k holds the token validity of the operation in first_tag[k], or in second_tag[k - 9]
  // from position 9 on, the same shift and reset as the boundary itself.
  op_tag_t                      gold_start_tag;
  op_tag_t                      gate_start_tag;
  logic    [BOUNDARY_DEPTH-1:0] op_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) op_valid <= '0;
    else op_valid <= {op_valid[BOUNDARY_DEPTH-2:0], gold_start_tag.token.valid};
  end

  logic [ FIRST_DIR_W-1:0] first_valid;
  logic [SECOND_DIR_W-1:0] second_valid;

  always_comb begin
    first_valid[1:0] = {2{gold_start_tag.token.valid}};
    for (int stage = 1; stage < FIRST_STAGES - 1; stage++) begin
      first_valid[2*stage+:2] = {2{op_valid[stage-1]}};
    end
    for (int stage = 0; stage < SECOND_STAGES - 1; stage++) begin
      second_valid[2*stage+:2] = {2{op_valid[FIRST_STAGES-1+stage]}};
    end
  end

  // CUT VALUES
  logic                    gold_negate;
  logic                    gate_negate;
  logic [ FIRST_DIR_W-1:0] gold_first;
  logic [ FIRST_DIR_W-1:0] gate_first;
  logic                    gold_first_last;
  logic                    gate_first_last;
  logic [SECOND_DIR_W-1:0] gold_second;
  logic [SECOND_DIR_W-1:0] gate_second;
  logic                    gold_second_last;
  logic                    gate_second_last;

  assign gold_negate = gold_start_tag.token.valid ? negate_shared : negate_gold;
  assign gate_negate = gold_start_tag.token.valid ? negate_shared : negate_gate;
  assign gold_first = (first_valid & first_shared) | (~first_valid & first_gold);
  assign gate_first = (first_valid & first_shared) | (~first_valid & first_gate);
  assign gold_first_last = op_valid[FIRST_STAGES-2] ? first_last_shared : first_last_gold;
  assign gate_first_last = op_valid[FIRST_STAGES-2] ? first_last_shared : first_last_gate;
  assign gold_second = (second_valid & second_shared) | (~second_valid & second_gold);
  assign gate_second = (second_valid & second_shared) | (~second_valid & second_gate);
  assign gold_second_last = op_valid[BOUNDARY_DEPTH-2] ? second_last_shared : second_last_gold;
  assign gate_second_last = op_valid[BOUNDARY_DEPTH-2] ? second_last_shared : second_last_gate;

  // COPIES
  logic                             gold_mat_ready;
  logic                             gate_mat_ready;
  logic                             gold_prep_valid;
  logic                             gate_prep_valid;
  logic                             gold_prep_last;
  logic                             gate_prep_last;
  logic [                      2:0] gold_prep_kind;
  logic [                      2:0] gate_prep_kind;
  logic [                      3:0] gold_prep_index;
  logic [                      3:0] gate_prep_index;
  logic [NUM_UNITS*UNIT_TAGS_W-1:0] gold_unit_tags;
  logic [NUM_UNITS*UNIT_TAGS_W-1:0] gate_unit_tags;
  logic [NUM_UNITS*UNIT_DIRS_W-1:0] gold_unit_dirs;
  logic [NUM_UNITS*UNIT_DIRS_W-1:0] gate_unit_dirs;
  logic [            NUM_UNITS-1:0] gold_unit_negate;
  logic [            NUM_UNITS-1:0] gate_unit_negate;

  tgl_qrd_gold u_gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mat_valid            (mat_valid),
      .mat_ready            (gold_mat_ready),
      .mat_last             (mat_last),
      .mat_row_index        (mat_row_index),
      .mat_hdr              (mat_hdr),
      .mat_row              (mat_row),
      .prep_valid           (gold_prep_valid),
      .prep_ready           (prep_ready),
      .prep_last            (gold_prep_last),
      .prep_kind            (gold_prep_kind),
      .prep_index           (gold_prep_index),
      .cut_start_negate     (gold_negate),
      .cut_first_dir        (gold_first),
      .cut_first_dir_last   (gold_first_last),
      .cut_second_dir       (gold_second),
      .cut_second_dir_last  (gold_second_last),
      .obs_start_tag        (gold_start_tag),
      .obs_unit_op_tag      (gold_unit_tags),
      .obs_unit_dir_use     (gold_unit_dirs),
      .obs_unit_start_negate(gold_unit_negate)
  );

  tgl_qrd_gate u_gate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mat_valid            (mat_valid),
      .mat_ready            (gate_mat_ready),
      .mat_last             (mat_last),
      .mat_row_index        (mat_row_index),
      .mat_hdr              (mat_hdr),
      .mat_row              (mat_row),
      .prep_valid           (gate_prep_valid),
      .prep_ready           (prep_ready),
      .prep_last            (gate_prep_last),
      .prep_kind            (gate_prep_kind),
      .prep_index           (gate_prep_index),
      .cut_start_negate     (gate_negate),
      .cut_first_dir        (gate_first),
      .cut_first_dir_last   (gate_first_last),
      .cut_second_dir       (gate_second),
      .cut_second_dir_last  (gate_second_last),
      .obs_start_tag        (gate_start_tag),
      .obs_unit_op_tag      (gate_unit_tags),
      .obs_unit_dir_use     (gate_unit_dirs),
      .obs_unit_start_negate(gate_unit_negate)
  );

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // CELL TAGS AND DIRECTIONS
  // Element 0 of an unpacked array sits at the top of its flattened port.
  function automatic op_tag_t unit_tag(input logic [NUM_UNITS*UNIT_TAGS_W-1:0] tags, input int unit,
                                       input int position);
    return tags[unit*UNIT_TAGS_W+(CELL_LATENCY-1-position)*TAG_W+:TAG_W];
  endfunction

  // The layout is checked by the shift of the token valid bits through each cell.
  logic [NUM_UNITS-1:0][CELL_LATENCY-1:0] gold_valid;
  logic [NUM_UNITS-1:0][CELL_LATENCY-1:0] gold_valid_q;
  logic                                   rst_n_q;

  always_comb begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        gold_valid[unit][position] = unit_tag(gold_unit_tags, unit, position).token.valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    gold_valid_q <= gold_valid;
    rst_n_q <= rst_n;
  end

  // Every check feeds one flag, so the proof has a single property. Fields that only steer data
  // (column, first, last, update) come from the same registers in both copies and are not compared.
  logic cells_equal;
  logic outputs_equal;

  always_comb begin
    cells_equal = 1'b1;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        op_tag_t gold_tag;
        op_tag_t gate_tag;
        gold_tag = unit_tag(gold_unit_tags, unit, position);
        gate_tag = unit_tag(gate_unit_tags, unit, position);
        if (gold_tag.token.valid != gate_tag.token.valid) cells_equal = 1'b0;
        if (gold_tag.token.valid) begin
          if (gold_tag.stage != gate_tag.stage || gold_tag.lag1 != gate_tag.lag1)
            cells_equal = 1'b0;
          if (gold_unit_dirs[unit*UNIT_DIRS_W+2*position+:2] !=
              gate_unit_dirs[unit*UNIT_DIRS_W+2*position+:2])
            cells_equal = 1'b0;
          if (position == 0 && gold_unit_negate[unit] != gate_unit_negate[unit]) cells_equal = 1'b0;
        end
        if (position > 0 && rst_n_q && gold_valid[unit][position] != gold_valid_q[unit][position-1])
          cells_equal = 1'b0;
      end
    end
  end

  // BOUNDARY START AND CONTROL OUTPUTS
  always_comb begin
    outputs_equal = gold_start_tag.token.valid == gate_start_tag.token.valid &&
        gold_mat_ready == gate_mat_ready && gold_prep_valid == gate_prep_valid;
    if (gold_start_tag.token.valid &&
        (gold_start_tag.busy != gate_start_tag.busy || gold_start_tag.stage != gate_start_tag.stage))
      outputs_equal = 1'b0;
    if (gold_prep_valid && (gold_prep_last != gate_prep_last || gold_prep_kind != gate_prep_kind ||
                            gold_prep_index != gate_prep_index))
      outputs_equal = 1'b0;
  end

  always_comb if (started) assert (cells_equal && outputs_equal);

  // REACH
  // A stage-0 cell with a valid token reads the boundary directions inside the window of the proof.
  logic stage0_read;

  always_comb begin
    stage0_read = 1'b0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      if (unit_tag(
              gold_unit_tags, unit, 1
          ).token.valid && unit_tag(
              gold_unit_tags, unit, 1
          ).stage == '0)
        stage0_read = 1'b1;
    end
  end

  always_comb cover (started && stage0_read);

endmodule
