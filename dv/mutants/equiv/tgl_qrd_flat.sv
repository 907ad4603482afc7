// QR array with its interfaces opened into flat ports, for the fault miter.
module tgl_qrd_flat
  import tgl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               mat_valid,
    output logic                               mat_ready,
    input  logic                               mat_last,
    input  logic        [           3:0]       mat_row_index,
    input  mat_hdr_t                           mat_hdr,
    input  logic        [MAX_LAYERS-1:0][31:0] mat_row,
    output logic                               prep_valid,
    input  logic                               prep_ready,
    output logic                               prep_last,
    output prep_kind_e                         prep_kind,
    output logic        [           3:0]       prep_index,
    output mat_hdr_t                           prep_hdr,
    output lll_status_t                        prep_status,
    output logic        [    PREP_W-1:0]       prep_data
);

  tgl_mat_if mat ();
  tgl_prep_if prep ();

  assign mat.valid = mat_valid;
  assign mat.last = mat_last;
  assign mat.row_index = mat_row_index;
  assign mat.hdr = mat_hdr;
  assign mat.row = mat_row;
  assign mat_ready = mat.ready;

  assign prep.ready = prep_ready;
  assign prep_valid = prep.valid;
  assign prep_last = prep.last;
  assign prep_kind = prep.kind;
  assign prep_index = prep.index;
  assign prep_hdr = prep.hdr;
  assign prep_status = prep.status;
  assign prep_data = prep.data;

  tgl_qrd u_qrd (
      .clk  (clk),
      .rst_n(rst_n),
      .mat  (mat),
      .prep (prep)
  );

endmodule
