// Lattice reduction of prepared contexts by two engines that take contexts in turn.
module tgl_lll
  import tgl_pkg::*;
  import tgl_lll_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          tgl_ctl_if.unit    ctl,
          tgl_prep_if.sink   prep_in,
          tgl_prep_if.source prep_out
);

  logic reset;
  logic unused_ctl;

  assign reset = !rst_n || ctl.dp_reset;
  assign unused_ctl = ^{ctl.flush, ctl.drain_req, prep_in.status};

  // ENGINE TURNS
  logic in_turn;
  logic out_turn;
  logic [ENGINES-1:0] in_ready;
  logic [ENGINES-1:0] out_valid;
  logic [ENGINES-1:0] out_ready;
  prep_kind_e out_kind[ENGINES];
  logic [3:0] out_index[ENGINES];
  logic [ENGINES-1:0] out_last;
  mat_hdr_t out_hdr[ENGINES];
  lll_status_t out_status[ENGINES];
  logic [PREP_W-1:0] out_data[ENGINES];

  // FINAL SIZE REDUCTION PORTS
  logic [ENGINES-1:0] final_start;
  logic [ENGINES-1:0] final_done;
  logic [ENGINES-1:0] final_overflow;
  logic [ENGINES-1:0] final_degenerate;
  logic [ENGINES-1:0] group_we;
  logic [DIM_W-1:0] group_j;
  lmat_t group_r;
  tmat_t group_t;
  tvec_t group_tinv_row;
  logic [ENGINES-1:0][COUNT_W-1:0] engine_n;
  lmat_t [ENGINES-1:0] engine_r;
  tmat_t [ENGINES-1:0] engine_t;
  tmat_t [ENGINES-1:0] engine_tinv;
  recip_vec_t [ENGINES-1:0] engine_recip;

  assign prep_in.ready = in_ready[in_turn] && !reset;

  always_ff @(posedge clk) begin
    if (reset) begin
      in_turn  <= 1'b0;
      out_turn <= 1'b0;
    end else begin
      if (prep_in.valid && prep_in.ready && prep_in.last) in_turn <= !in_turn;
      if (prep_out.valid && prep_out.ready && prep_out.last) out_turn <= !out_turn;
    end
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign out_ready[engine] = out_turn == 1'(engine) && prep_out.ready;

    tgl_lll_engine u_engine (
        .clk             (clk),
        .reset           (reset),
        .in_valid        (prep_in.valid && in_turn == 1'(engine)),
        .in_ready        (in_ready[engine]),
        .in_kind         (prep_in.kind),
        .in_index        (prep_in.index),
        .in_last         (prep_in.last),
        .in_hdr          (prep_in.hdr),
        .in_data         (prep_in.data),
        .out_valid       (out_valid[engine]),
        .out_ready       (out_ready[engine]),
        .out_kind        (out_kind[engine]),
        .out_index       (out_index[engine]),
        .out_last        (out_last[engine]),
        .out_hdr         (out_hdr[engine]),
        .out_status      (out_status[engine]),
        .out_data        (out_data[engine]),
        .final_start     (final_start[engine]),
        .final_done      (final_done[engine]),
        .final_overflow  (final_overflow[engine]),
        .final_degenerate(final_degenerate[engine]),
        .group_we        (group_we[engine]),
        .group_j         (group_j),
        .group_r         (group_r),
        .group_t         (group_t),
        .group_tinv_row  (group_tinv_row),
        .n               (engine_n[engine]),
        .r_mat           (engine_r[engine]),
        .t_mat           (engine_t[engine]),
        .tinv_mat        (engine_tinv[engine]),
        .recip           (engine_recip[engine])
    );
  end

  // SHARED FINAL SIZE REDUCTION
  tgl_lll_final u_final (
      .clk           (clk),
      .reset         (reset),
      .start         (final_start),
      .n             (engine_n),
      .r             (engine_r),
      .t             (engine_t),
      .tinv          (engine_tinv),
      .recip         (engine_recip),
      .done          (final_done),
      .overflow      (final_overflow),
      .degenerate    (final_degenerate),
      .group_we      (group_we),
      .group_j       (group_j),
      .group_r       (group_r),
      .group_t       (group_t),
      .group_tinv_row(group_tinv_row)
  );

  // OUTPUT SELECT
  // Each engine sends its beats from its own output register, so only this select lies between those
  // registers and the bounds unit.
  assign prep_out.valid  = out_valid[out_turn];
  assign prep_out.kind   = out_kind[out_turn];
  assign prep_out.index  = out_index[out_turn];
  assign prep_out.last   = out_last[out_turn];
  assign prep_out.hdr    = out_hdr[out_turn];
  assign prep_out.status = out_status[out_turn];
  assign prep_out.data   = out_data[out_turn];

endmodule
