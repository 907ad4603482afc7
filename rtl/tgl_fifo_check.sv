// Handshake and occupancy checks of the register FIFO, bound into every instance.
module tgl_fifo_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       push,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop,
    input logic [          WIDTH-1:0] head,
    input logic                       valid,
    input logic                       room,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic reset;

  assign reset = !rst_n || clear;

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (reset) !$isunknown({push, pop}))
  else $error("push or pop is unknown");

  assert property (@(posedge clk) disable iff (reset) push |-> room || pop)
  else $error("push into a full FIFO");

  assert property (@(posedge clk) disable iff (reset) pop |-> valid)
  else $error("pop from an empty FIFO");

  assert property (@(posedge clk) disable iff (reset) push |-> !$isunknown(push_data))
  else $error("unknown data pushed");

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (reset) count <= COUNT_W'(DEPTH))
  else $error("count %0d is past DEPTH %0d", count, DEPTH);

  assert property (@(posedge clk) disable iff (reset) valid |-> !$isunknown(head))
  else $error("head is unknown while the FIFO holds an entry");

  cover property (@(posedge clk) disable iff (reset) !room);
  cover property (@(posedge clk) disable iff (reset) push && pop && valid);

endmodule

bind tgl_fifo tgl_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .valid    (valid),
    .room     (room),
    .count    (count)
);
