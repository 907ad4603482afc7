interface tb_sys_if (
  input logic clk
);
  logic        rst_n;
  logic        irq;
  longint      cycle;
  int          progress_cycle;  // last cycle with a stream or register write handshake
endinterface
