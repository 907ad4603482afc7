// Prepared context beats into the context store.
interface tgl_prep_if;
  import tgl_pkg::*;

  logic                     valid;
  logic                     ready;
  logic                     last;  // last beat of the context
  prep_kind_e               kind;
  logic        [       3:0] index;
  mat_hdr_t                 hdr;  // stable over all beats of a context
  lll_status_t              status;
  logic        [PREP_W-1:0] data;

  modport source(
      output valid,
      output last,
      output kind,
      output index,
      output hdr,
      output status,
      output data,
      input ready
  );
  modport sink(
      input valid,
      input last,
      input kind,
      input index,
      input hdr,
      input status,
      input data,
      output ready
  );
  modport monitor(
      input valid,
      input last,
      input kind,
      input index,
      input hdr,
      input status,
      input data,
      input ready
  );
endinterface
