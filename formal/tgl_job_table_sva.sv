// Push order, client and occupancy checks of the job table, bound into every instance.
module tgl_job_table_sva
  import tgl_pkg::*;
#(
    parameter int DEPTH = JOB_DEPTH,
    parameter int CLIENTS = 3,
    parameter int AHEAD = 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic              push,
    input job_desc_t         push_desc,
    input logic              full,
    input logic              empty,
    input logic [SLOT_W:0]   count,
    input logic [SLOT_W-1:0] push_slot,

    input logic      [$clog2(AHEAD+1)-1:0] window_count[CLIENTS],
    input job_desc_t                       window_desc [CLIENTS][AHEAD],
    input logic      [ $clog2(DEPTH)-1:0]  window_slot [CLIENTS][AHEAD],
    input logic      [       CLIENTS-1:0]  advance
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int OWNER = CLIENTS - 1;

  logic reset;

  assign reset = !rst_n || clear;

  // REFERENCE QUEUE
  job_desc_t        stored [DEPTH];
  logic [CNT_W-1:0] pushed;
  logic [CNT_W-1:0] took   [CLIENTS];
  logic [CNT_W-1:0] held;

  assign held = pushed - took[OWNER];

  always_ff @(posedge clk) begin
    if (reset) begin
      pushed <= '0;
      for (int c = 0; c < CLIENTS; c++) took[c] <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      for (int c = 0; c < CLIENTS; c++) begin
        if (advance[c]) took[c] <= took[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && !reset) stored[pushed[PTR_W-1:0]] <= push_desc;
  end

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (reset) push |-> !full)
  else $error("push into a full job table");

  assert property (@(posedge clk) disable iff (reset) count == (SLOT_W + 1)'(held))
  else $error("job count %0d, expected %0d", count, held);

  assert property (@(posedge clk) disable iff (reset)
      empty == (held == '0) && full == (held == CNT_W'(DEPTH)))
  else $error("full or empty disagrees with the count");

  assert property (@(posedge clk) disable iff (reset) push_slot == SLOT_W'(pushed[PTR_W-1:0]))
  else $error("push slot %0d out of order", push_slot);

  // CLIENTS
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic valid;

    assign valid = window_count[c] != '0;

    assert property (@(posedge clk) disable iff (reset) valid |-> took[c] != pushed)
    else $error("client %0d passed the head", c);

    assert property (@(posedge clk) disable iff (reset) CNT_W'(pushed - took[c]) <= CNT_W'(DEPTH))
    else $error("client %0d behind the freed entries", c);

    assert property (@(posedge clk) disable iff (reset) valid |->
        window_slot[c][0] == took[c][PTR_W-1:0] && window_desc[c][0] == stored[took[c][PTR_W-1:0]])
    else $error("client %0d sees slot %0d out of push order", c, window_slot[c][0]);

    if (c != OWNER) begin : g_before_owner
      assert property (@(posedge clk) disable iff (reset) advance[OWNER] |-> took[OWNER] != took[c])
      else $error("entry freed before client %0d took it", c);
    end
  end

  // COVERAGE
  cover property (@(posedge clk) full && advance[OWNER]);

endmodule

bind tgl_job_table tgl_job_table_sva #(
    .DEPTH  (DEPTH),
    .CLIENTS(CLIENTS),
    .AHEAD  (AHEAD)
) u_job_table_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .push        (push),
    .push_desc   (push_desc),
    .full        (full),
    .empty       (empty),
    .count       (count),
    .push_slot   (push_slot),
    .window_count(window_count),
    .window_desc (window_desc),
    .window_slot (window_slot),
    .advance     (advance)
);
