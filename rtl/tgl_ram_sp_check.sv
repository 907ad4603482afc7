// Port checks of the single-port RAM, bound into every instance.
module tgl_ram_sp_check #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata
);

  // The RAM has no reset, so the checks start at the third clock edge. The owner's control state
  // must be reset from the first edge on, which means rst_n is held low from time zero. The edge count
  // starts from an initial value because a random start state would otherwise arm the checks at once.
  logic             started;
  logic [      1:0] edges;
  logic [DEPTH-1:0] written;  // addresses that hold a known word
  logic             read_q;
  logic             read_known_q;

  initial edges = '0;

  always @(posedge clk) begin
    if (edges != 2'd2) edges <= edges + 1'b1;
  end

  assign started = (edges == 2'd2);

  always_ff @(posedge clk) begin
    if (started !== 1'b1) begin
      written <= '0;
    end else if (en === 1'b1 && we === 1'b1 && !$isunknown(addr) && int'(addr) < DEPTH) begin
      written[addr] <= !$isunknown(wdata);
    end
  end

  always_ff @(posedge clk) begin
    read_q <= started === 1'b1 && en === 1'b1 && we === 1'b0;
    read_known_q <= !$isunknown(addr) && int'(addr) < DEPTH && written[addr] === 1'b1;
  end

  // CONTROL
  assert property (@(posedge clk) started === 1'b1 |-> !$isunknown(en))
  else $error("en is unknown");

  assert property (@(posedge clk) started === 1'b1 && en |-> !$isunknown(we))
  else $error("we is unknown during an access");

  assert property (@(posedge clk) started === 1'b1 && en |-> !$isunknown(addr))
  else $error("addr is unknown during an access");

  assert property (@(posedge clk) started === 1'b1 && en |-> int'(addr) < DEPTH)
  else $error("addr %0d is past DEPTH %0d", addr, DEPTH);

  // READ DATA
  assert property (@(posedge clk) read_q && read_known_q |-> !$isunknown(rdata))
  else $error("rdata is unknown after a read of a written address");

  // COVERAGE
  cover property (@(posedge clk) en && we);
  cover property (@(posedge clk) en && !we);
  cover property (@(posedge clk) en && we ##1 en && !we);
  cover property (@(posedge clk) en && !we ##1 en && !we);

endmodule

bind tgl_ram_sp tgl_ram_sp_check #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_sp_check (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
