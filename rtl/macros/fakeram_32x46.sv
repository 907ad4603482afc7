// Simulation model of the ASAP7 fakeram_32x46 single-port macro.
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  localparam int DEPTH = 32;
  localparam int WIDTH = 46;

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  // Drive x after a write or idle cycle to expose readers that hold on to rd_out
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= 'x;
  end

endmodule
