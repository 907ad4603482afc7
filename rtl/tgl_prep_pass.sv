// Direct connection of the QR beats to the context store in builds without reduction.
module tgl_prep_pass (
    tgl_prep_if.sink   prep_in,
    tgl_prep_if.source prep_out
);

  assign prep_out.valid  = prep_in.valid;
  assign prep_out.last   = prep_in.last;
  assign prep_out.kind   = prep_in.kind;
  assign prep_out.index  = prep_in.index;
  assign prep_out.hdr    = prep_in.hdr;
  assign prep_out.status = prep_in.status;
  assign prep_out.data   = prep_in.data;
  assign prep_in.ready   = prep_out.ready;

endmodule
