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
  localparam int TRACK_DEPTH = 2 * PERIOD + 2;  // positions followed past the boundary
  localparam int AGE_MAX = 255;

  // RESET AT START
  // Every part of the array takes rst_n through one register, so a reset in the first cycle has
  // set both copies to their reset state two cycles later, and the checks start there.
  logic [1:0] warmup = 2'd0;
  logic started;

  always_ff @(posedge clk) if (warmup != 2'd2) warmup <= warmup + 1'b1;

  assign started = warmup == 2'd2;

  always_comb if (warmup == 2'd0) assume (!rst_n);

  // RESET STAGE
  // rst_n_stage stands for the reset stage of every part of both copies.
  logic rst_n_stage;
  logic rst_n_stage_q;

  always_ff @(posedge clk) begin
    rst_n_stage   <= rst_n;
    rst_n_stage_q <= rst_n_stage;
  end

  // CYCLES SINCE RESET
  // Age 0 is the first cycle after the reset stage was low, and the count stops at AGE_MAX.
  logic [7:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n_stage) age <= '0;
    else if (age != 8'(AGE_MAX)) age <= age + 1'b1;
  end

  // BOUNDARY TAG VALIDITY
  // Position k holds the token validity of the operation that left the boundary start k + 1
  // cycles ago. The boundary itself keeps the first 17 positions, and the rest are followed here
  // so that the last writer of every direction register can be named.
  op_tag_t                   gold_start_tag;
  op_tag_t                   gate_start_tag;
  logic    [TRACK_DEPTH-1:0] op_valid;

  always_ff @(posedge clk) begin
    if (!rst_n_stage) op_valid <= '0;
    else op_valid <= {op_valid[TRACK_DEPTH-2:0], gold_start_tag.token.valid};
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

  // OBSERVED STATE OF THE COPIES
  logic                                gold_mat_ready;
  logic                                gate_mat_ready;
  logic                                gold_prep_valid;
  logic                                gate_prep_valid;
  logic                                gold_prep_last;
  logic                                gate_prep_last;
  logic   [                       2:0] gold_prep_kind;
  logic   [                       2:0] gate_prep_kind;
  logic   [                       3:0] gold_prep_index;
  logic   [                       3:0] gate_prep_index;
  logic   [ NUM_UNITS*UNIT_TAGS_W-1:0] gold_unit_tags;
  logic   [ NUM_UNITS*UNIT_TAGS_W-1:0] gate_unit_tags;
  logic   [ NUM_UNITS*UNIT_DIRS_W-1:0] gold_unit_dirs;
  logic   [ NUM_UNITS*UNIT_DIRS_W-1:0] gate_unit_dirs;
  logic   [             NUM_UNITS-1:0] gold_unit_negate;
  logic   [             NUM_UNITS-1:0] gate_unit_negate;
  logic   [             NUM_UNITS-1:0] gold_unit_lag_negate;
  logic   [             NUM_UNITS-1:0] gate_unit_lag_negate;
  logic   [ NUM_UNITS*CORDIC_ITER-1:0] gold_unit_lag_first;
  logic   [ NUM_UNITS*CORDIC_ITER-1:0] gate_unit_lag_first;
  logic   [ NUM_UNITS*CORDIC_ITER-1:0] gold_unit_lag_second;
  logic   [ NUM_UNITS*CORDIC_ITER-1:0] gate_unit_lag_second;
  logic   [             NUM_UNITS-1:0] gold_unit_rst_n;
  logic   [             NUM_UNITS-1:0] gate_unit_rst_n;
  logic                                gold_boundary_rst_n;
  logic                                gate_boundary_rst_n;
  logic                                gold_row_rst_n;
  logic                                gate_row_rst_n;
  logic                                gold_out_rst_n;
  logic                                gate_out_rst_n;
  logic   [               PHASE_W-1:0] gold_phase;
  logic   [               PHASE_W-1:0] gate_phase;
  logic   [                       3:0] gold_row_count;
  logic   [                       3:0] gate_row_count;
  logic                                gold_out_busy;
  logic                                gate_out_busy;
  token_t [           TOKEN_DEPTH-1:0] gold_token_pipe;
  token_t [           TOKEN_DEPTH-1:0] gate_token_pipe;
  logic   [                       2:0] gold_recip_count;
  logic   [                       2:0] gate_recip_count;
  logic   [                       5:0] gold_recip_valid;
  logic   [                       5:0] gate_recip_valid;
  logic   [                       5:0] gold_beat;
  logic   [                       5:0] gate_beat;
  logic                                gold_draining;
  logic                                gate_draining;
  logic   [              16*TAG_W-1:0] gold_first_tags;
  logic   [              16*TAG_W-1:0] gate_first_tags;
  logic   [ (SECOND_STAGES)*TAG_W-1:0] gold_second_tags;
  logic   [ (SECOND_STAGES)*TAG_W-1:0] gate_second_tags;
  logic   [            NUM_STAGES-1:0] gold_dir_negate;
  logic   [            NUM_STAGES-1:0] gate_dir_negate;
  logic   [NUM_STAGES*CORDIC_ITER-1:0] gold_dir_first;
  logic   [NUM_STAGES*CORDIC_ITER-1:0] gate_dir_first;
  logic   [NUM_STAGES*CORDIC_ITER-1:0] gold_dir_second;
  logic   [NUM_STAGES*CORDIC_ITER-1:0] gate_dir_second;

  // COPIES
  tgl_qrd_gold u_gold (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mat_valid                 (mat_valid),
      .mat_ready                 (gold_mat_ready),
      .mat_last                  (mat_last),
      .mat_row_index             (mat_row_index),
      .mat_hdr                   (mat_hdr),
      .mat_row                   (mat_row),
      .prep_valid                (gold_prep_valid),
      .prep_ready                (prep_ready),
      .prep_last                 (gold_prep_last),
      .prep_kind                 (gold_prep_kind),
      .prep_index                (gold_prep_index),
      .cut_start_negate          (gold_negate),
      .cut_first_dir             (gold_first),
      .cut_first_dir_last        (gold_first_last),
      .cut_second_dir            (gold_second),
      .cut_second_dir_last       (gold_second_last),
      .obs_start_tag             (gold_start_tag),
      .obs_unit_op_tag           (gold_unit_tags),
      .obs_unit_dir_use          (gold_unit_dirs),
      .obs_unit_start_negate     (gold_unit_negate),
      .obs_unit_lag_negate       (gold_unit_lag_negate),
      .obs_unit_lag_first        (gold_unit_lag_first),
      .obs_unit_lag_second       (gold_unit_lag_second),
      .obs_unit_stage_rst_n      (gold_unit_rst_n),
      .obs_row_rst_n             (gold_row_rst_n),
      .obs_out_rst_n             (gold_out_rst_n),
      .obs_u_boundary_stage_rst_n(gold_boundary_rst_n),
      .obs_phase                 (gold_phase),
      .obs_row_count             (gold_row_count),
      .obs_out_busy              (gold_out_busy),
      .obs_token_pipe            (gold_token_pipe),
      .obs_recip_count           (gold_recip_count),
      .obs_u_recip_valid_pipe    (gold_recip_valid),
      .obs_beat                  (gold_beat),
      .obs_draining              (gold_draining),
      .obs_first_tags            (gold_first_tags),
      .obs_second_tags           (gold_second_tags),
      .obs_negate                (gold_dir_negate),
      .obs_dir_first             (gold_dir_first),
      .obs_dir_second            (gold_dir_second)
  );

  tgl_qrd_gate u_gate (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .mat_valid                 (mat_valid),
      .mat_ready                 (gate_mat_ready),
      .mat_last                  (mat_last),
      .mat_row_index             (mat_row_index),
      .mat_hdr                   (mat_hdr),
      .mat_row                   (mat_row),
      .prep_valid                (gate_prep_valid),
      .prep_ready                (prep_ready),
      .prep_last                 (gate_prep_last),
      .prep_kind                 (gate_prep_kind),
      .prep_index                (gate_prep_index),
      .cut_start_negate          (gate_negate),
      .cut_first_dir             (gate_first),
      .cut_first_dir_last        (gate_first_last),
      .cut_second_dir            (gate_second),
      .cut_second_dir_last       (gate_second_last),
      .obs_start_tag             (gate_start_tag),
      .obs_unit_op_tag           (gate_unit_tags),
      .obs_unit_dir_use          (gate_unit_dirs),
      .obs_unit_start_negate     (gate_unit_negate),
      .obs_unit_lag_negate       (gate_unit_lag_negate),
      .obs_unit_lag_first        (gate_unit_lag_first),
      .obs_unit_lag_second       (gate_unit_lag_second),
      .obs_unit_stage_rst_n      (gate_unit_rst_n),
      .obs_row_rst_n             (gate_row_rst_n),
      .obs_out_rst_n             (gate_out_rst_n),
      .obs_u_boundary_stage_rst_n(gate_boundary_rst_n),
      .obs_phase                 (gate_phase),
      .obs_row_count             (gate_row_count),
      .obs_out_busy              (gate_out_busy),
      .obs_token_pipe            (gate_token_pipe),
      .obs_recip_count           (gate_recip_count),
      .obs_u_recip_valid_pipe    (gate_recip_valid),
      .obs_beat                  (gate_beat),
      .obs_draining              (gate_draining),
      .obs_first_tags            (gate_first_tags),
      .obs_second_tags           (gate_second_tags),
      .obs_negate                (gate_dir_negate),
      .obs_dir_first             (gate_dir_first),
      .obs_dir_second            (gate_dir_second)
  );

  // LOOKUPS
  // Checks that depend on the phase loop over its codes, so every lookup is a constant.
  function automatic int residue(input int value);
    return ((value % PERIOD) + PERIOD) % PERIOD;
  endfunction

  // phase at which the boundary starts each stage
  function automatic int stage_phase(input int stage);
    for (int phase = 0; phase < PERIOD; phase++) begin
      if (BOUNDARY_STAGE[phase] == stage) return phase;
    end
    return 0;
  endfunction

  // Element 0 of an unpacked array sits at the top of its flattened port.
  function automatic op_tag_t unit_tag(input logic [NUM_UNITS*UNIT_TAGS_W-1:0] tags, input int unit,
                                       input int position);
    return tags[unit*UNIT_TAGS_W+(CELL_LATENCY-1-position)*TAG_W+:TAG_W];
  endfunction

  // boundary tag at position 0 (start), 1 to 9 (complex vectoring) and 10 to 17 (real vectoring)
  function automatic op_tag_t boundary_tag(input op_tag_t start, input logic [16*TAG_W-1:0] first,
                                           input logic [SECOND_STAGES*TAG_W-1:0] second,
                                           input int position);
    if (position == 0) return start;
    if (position <= FIRST_STAGES) return first[(position-1)*TAG_W+:TAG_W];
    return second[(position-1-FIRST_STAGES)*TAG_W+:TAG_W];
  endfunction

  // Directions of one cell position for one stage, in the register layout of the boundary.
  function automatic logic [1:0] register_dirs(
      input logic negate_bit, input logic [CORDIC_ITER-1:0] first,
      input logic [CORDIC_ITER-1:0] second, input int position);
    if (position == 0) return {negate_bit, first[0]};
    if (position <= COMP_POSITION) return position_dirs(first, position);
    return position_dirs(second, position);
  endfunction

  function automatic logic [1:0] stage_dirs(
      input logic [NUM_STAGES-1:0] negate_bits, input logic [NUM_STAGES*CORDIC_ITER-1:0] first,
      input logic [NUM_STAGES*CORDIC_ITER-1:0] second, input int stage, input int position);
    return register_dirs(
        negate_bits[stage],
        first[(NUM_STAGES-1-stage)*CORDIC_ITER+:CORDIC_ITER],
        second[(NUM_STAGES-1-stage)*CORDIC_ITER+:CORDIC_ITER],
        position
    );
  endfunction

  // validity of the boundary operation at a position, start included
  logic [TRACK_DEPTH:0] track_valid;

  assign track_valid = {op_valid, gold_start_tag.token.valid};

  // HISTORY SINCE RESET
  // Phase, tokens and boundary starts follow from the age, and no valid token is younger than the
  // row accept that produced it.
  logic history_ok;

  always_comb begin
    history_ok = 1'b1;
    for (int count = 0; count < AGE_MAX; count++) begin
      if (int'(age) == count && int'(gold_phase) != residue(count)) history_ok = 1'b0;
    end
    for (int position = 0; position < TOKEN_DEPTH; position++) begin
      if (gold_token_pipe[position].valid && age < 8'(15 + position)) history_ok = 1'b0;
    end
    for (int position = 0; position < TRACK_DEPTH; position++) begin
      if (op_valid[position] && age < 8'(16 + position)) history_ok = 1'b0;
    end

    // The last tag only carries its token out, so its busy and stage bits are gone.
    for (int position = 0; position <= BOUNDARY_DEPTH; position++) begin
      op_tag_t gold_tag;
      op_tag_t gate_tag;
      int      expected;
      gold_tag = boundary_tag(gold_start_tag, gold_first_tags, gold_second_tags, position);
      gate_tag = boundary_tag(gate_start_tag, gate_first_tags, gate_second_tags, position);
      if (position < BOUNDARY_DEPTH) begin
        for (int phase = 0; phase < PERIOD; phase++) begin
          expected = BOUNDARY_STAGE[residue(phase-position)];
          if (int'(gold_phase) == phase) begin
            if (gold_tag.busy != (age > 8'(position) && expected >= 0)) history_ok = 1'b0;
            if (gate_tag.busy != (age >= 8'(position) && expected >= 0)) history_ok = 1'b0;
            if (age >= 8'(position) && (gold_tag.stage != STAGE_W'(expected) ||
                                        gate_tag.stage != STAGE_W'(expected)))
              history_ok = 1'b0;
          end
        end
      end
      if (position > 0 && gold_tag.token.valid != op_valid[position-1]) history_ok = 1'b0;
      if (gold_tag.token.valid != gate_tag.token.valid) history_ok = 1'b0;
      if (gold_tag.token.valid && (gold_tag.token.last != gate_tag.token.last ||
                                   gold_tag.token.update != gate_tag.token.update))
        history_ok = 1'b0;
    end
  end

  // TOKENS OF BOUNDARY AND CELLS
  // A boundary operation took its token from the row pipe, and a valid cell operation has a valid
  // boundary operation of its row as many positions ahead as its tap is past its stage start.
  logic links_ok;

  always_comb begin
    links_ok = 1'b1;

    // Leads reach 14, and up to there the row pipe still holds the token of every stage.
    for (int position = 0; position < 14; position++) begin
      op_tag_t gold_tag;
      gold_tag = boundary_tag(gold_start_tag, gold_first_tags, gold_second_tags, position);
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        if (gold_tag.busy && int'(gold_tag.stage) == stage &&
            track_valid[position] != gold_token_pipe[STAGE_START[stage]+position].valid)
          links_ok = 1'b0;
      end
    end
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        op_tag_t gold_tag;
        gold_tag = unit_tag(gold_unit_tags, unit, position);
        for (int phase = 0; phase < PERIOD; phase++) begin
          int slot_phase;
          int lead;
          slot_phase = residue(phase - position);
          lead = UNIT_TAP[unit][slot_phase] - STAGE_START[SLOT[unit][slot_phase].stage];
          if (int'(gold_phase) == phase && gold_tag.token.valid) begin
            if (!SLOT[unit][slot_phase].valid || lead < 1) links_ok = 1'b0;
            else if (!gold_tag.busy || gold_tag.lag1 != (lead == 1) ||
                     gold_tag.stage != SLOT[unit][slot_phase].stage ||
                     !track_valid[position+lead])
              links_ok = 1'b0;
          end
        end
      end
    end
    if (int'(gold_phase) >= PERIOD) links_ok = 1'b0;
  end

  // DIRECTION REGISTERS
  // A register group was last written by the operation of its stage that is now between 1 and 15
  // positions past the group. If that operation was valid, the group holds the shared value in both
  // copies. The lag registers of every unit hold the directions of the operation one position past
  // them.
  logic dirs_ok;

  always_comb begin
    dirs_ok = 1'b1;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        for (int phase = 0; phase < PERIOD; phase++) begin
          int writer;
          writer = position + 1 + residue(phase - position - 1 - stage_phase(stage));
          if (int'(gold_phase) == phase && age > 8'(writer) && track_valid[writer] && stage_dirs(
                  gold_dir_negate, gold_dir_first, gold_dir_second, stage, position
              ) != stage_dirs(
                  gate_dir_negate, gate_dir_first, gate_dir_second, stage, position
              ))
            dirs_ok = 1'b0;
        end
      end
    end
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        if (op_valid[position] && register_dirs(
                gold_unit_lag_negate[unit],
                gold_unit_lag_first[unit*CORDIC_ITER+:CORDIC_ITER],
                gold_unit_lag_second[unit*CORDIC_ITER+:CORDIC_ITER],
                position
            ) != register_dirs(
                gate_unit_lag_negate[unit],
                gate_unit_lag_first[unit*CORDIC_ITER+:CORDIC_ITER],
                gate_unit_lag_second[unit*CORDIC_ITER+:CORDIC_ITER],
                position
            ))
          dirs_ok = 1'b0;
      end
    end
  end

  // LONG-LIVED STATE
  logic state_equal;

  always_comb begin
    state_equal = gold_phase == gate_phase && gold_row_count == gate_row_count &&
        gold_out_busy == gate_out_busy && gold_recip_count == gate_recip_count &&
        gold_recip_valid == gate_recip_valid && gold_beat == gate_beat &&
        gold_draining == gate_draining;
    for (int position = 0; position < TOKEN_DEPTH; position++) begin
      if (gold_token_pipe[position].valid != gate_token_pipe[position].valid) state_equal = 1'b0;
      if (gold_token_pipe[position].valid && gold_token_pipe[position] != gate_token_pipe[position])
        state_equal = 1'b0;
    end
  end

  // RESET STAGES
  // Every reset stage of both copies holds rst_n of the last cycle.
  logic resets_ok;

  always_comb begin
    resets_ok = gold_row_rst_n == rst_n_stage && gate_row_rst_n == rst_n_stage &&
        gold_out_rst_n == rst_n_stage && gate_out_rst_n == rst_n_stage &&
        gold_boundary_rst_n == rst_n_stage && gate_boundary_rst_n == rst_n_stage &&
        gold_unit_rst_n == {NUM_UNITS{rst_n_stage}} && gate_unit_rst_n == {NUM_UNITS{rst_n_stage}};
  end

  // CELL TAGS AND DIRECTIONS
  // The layout is checked by the shift of the token valid bits through each cell.
  logic [NUM_UNITS-1:0][CELL_LATENCY-1:0] gold_valid;
  logic [NUM_UNITS-1:0][CELL_LATENCY-1:0] gold_valid_q;

  always_comb begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      for (int position = 0; position < CELL_LATENCY; position++) begin
        gold_valid[unit][position] = unit_tag(gold_unit_tags, unit, position).token.valid;
      end
    end
  end

  always_ff @(posedge clk) gold_valid_q <= gold_valid;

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
          if (gold_tag != gate_tag) cells_equal = 1'b0;
          if (gold_unit_dirs[unit*UNIT_DIRS_W+2*position+:2] !=
              gate_unit_dirs[unit*UNIT_DIRS_W+2*position+:2])
            cells_equal = 1'b0;
          if (position == 0 && gold_unit_negate[unit] != gate_unit_negate[unit]) cells_equal = 1'b0;
        end
        if (position > 0 && rst_n_stage_q &&
            gold_valid[unit][position] != gold_valid_q[unit][position-1])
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

  // The cell and output checks are the claim. The others are the invariant that makes it
  // inductive, and they are proved with it.
  always_comb if (started) assert (cells_equal);
  always_comb if (started) assert (outputs_equal);
  always_comb if (started) assert (state_equal);
  always_comb if (started) assert (history_ok);
  always_comb if (started) assert (links_ok);
  always_comb if (started) assert (dirs_ok);
  always_comb if (warmup != 2'd0) assert (resets_ok);
  always_comb if (warmup == 2'd1) assert (!rst_n_stage);

  // REACH
  // A stage-0 cell with a valid token reads the boundary directions, and the faulty copy starts an
  // operation that the original does not.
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

  always_comb cover (started && rst_n_stage && gate_start_tag.busy && !gold_start_tag.busy);

endmodule
