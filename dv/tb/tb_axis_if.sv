interface tb_axis_if (
  input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [31:0]  tkeep;
  logic         tlast;
  logic [8:0]   tuser;
endinterface
