// Indirect context readback.
interface tgl_rb_if;
  import tgl_pkg::*;

  logic        req;  // held until ack
  logic [31:0] addr;  // CTX_ADDR register
  logic        ack;
  logic [31:0] data;

  modport regs(output req, output addr, input ack, input data);
  modport ctx(input req, input addr, output ack, output data);
endinterface
