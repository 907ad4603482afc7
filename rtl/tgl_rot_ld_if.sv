// Consumer cache load of the rotation unit.
interface tgl_rot_ld_if;
  import tgl_pkg::*;

  logic              valid;
  logic              entry;
  logic [       4:0] beat;  // 0 to 15: rows of Q, 16: reciprocals, 17: displacement
  logic [PREP_W-1:0] data;  // in the packing of the matching prep beat

  modport ctx(output valid, output entry, output beat, output data);
  modport consumer(input valid, input entry, input beat, input data);
endinterface
