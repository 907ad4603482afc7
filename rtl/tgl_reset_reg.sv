// Reset register that hands rst_n to one unit a cycle later.
module tgl_reset_reg (
    input  logic clk,
    input  logic rst_n,
    output logic unit_rst_n
);

  // Every unit has a copy of its own, so synthesis must not join the copies.
  (* keep *) logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  assign unit_rst_n = rst_n_q;

endmodule
