// Consumer cache load of the rotation unit.
interface tgl_rot_ld_if;
  import tgl_pkg::*;

  logic                valid;
  logic                entry;
  logic [3:0]          beat;  // 0 to 7: Q1^H row, 8: displacement and reciprocals
  logic [PREP_W-1:0]   data;

  modport ctx (output valid, output entry, output beat, output data);
  modport consumer (input valid, input entry, input beat, input data);
endinterface
