// Formal harness of the job table with free pushes, clears and client advances.
module tgl_job_table_formal
  import tgl_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int CLIENTS = 3,
    parameter int AHEAD   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               push,
    input job_desc_t          push_desc,
    input logic [CLIENTS-1:0] advance
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int OWNER = CLIENTS - 1;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // DUT
  logic              full;
  logic              empty;
  logic [SLOT_W:0]   count;
  logic [SLOT_W-1:0] push_slot;

  tgl_job_if client[CLIENTS] ();

  tgl_job_table #(
      .DEPTH  (DEPTH),
      .CLIENTS(CLIENTS),
      .AHEAD  (AHEAD)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_desc(push_desc),
      .full     (full),
      .empty    (empty),
      .count    (count),
      .push_slot(push_slot),
      .client   (client)
  );

  logic [CLIENTS-1:0] valid;
  logic [CLIENTS-1:0] taken;
  logic [SLOT_W-1:0]  slot  [CLIENTS];
  job_desc_t          desc  [CLIENTS];

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign client[c].advance = advance[c];
    assign valid[c] = client[c].valid;
    assign slot[c] = client[c].slot;
    assign desc[c] = client[c].desc;
    assign taken[c] = advance[c] && valid[c];
  end

  // REFERENCE QUEUE
  logic      reset;
  logic      checking;
  logic [CNT_W-1:0] pushed;
  logic [CNT_W-1:0] took   [CLIENTS];
  logic [TAG_W-1:0] stored [DEPTH];

  assign reset = !rst_n || clear;
  assign checking = started && !reset;

  always_ff @(posedge clk) begin
    if (reset) begin
      pushed <= '0;
      for (int c = 0; c < CLIENTS; c++) took[c] <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      for (int c = 0; c < CLIENTS; c++) begin
        if (taken[c]) took[c] <= took[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push && !reset) stored[pushed[PTR_W-1:0]] <= push_desc.tag;
  end

  // ENVIRONMENT
  // The register file pushes only into a table with room, and a job leaves egress only after the
  // other two clients are done with it.
  always_comb begin
    if (!started) assume (!rst_n);
    if (push) assume (!full);
    for (int c = 0; c < OWNER; c++) begin
      if (taken[OWNER]) assume (took[OWNER] != took[c]);
    end
  end

  // ORDER
  always_comb begin
    if (checking) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (valid[c]) begin
          assert (took[c] != pushed);
          assert (slot[c] == SLOT_W'(took[c][PTR_W-1:0]));
          assert (desc[c].tag == stored[took[c][PTR_W-1:0]]);
        end
        assert (CNT_W'(pushed - took[c]) <= CNT_W'(DEPTH));
      end
    end
  end

  // OCCUPANCY
  logic [CNT_W-1:0] held;

  assign held = pushed - took[OWNER];

  always_comb begin
    if (checking) begin
      assert (count == (SLOT_W + 1)'(held));
      assert (empty == (held == '0));
      assert (full == (held == CNT_W'(DEPTH)));
      assert (push_slot == SLOT_W'(pushed[PTR_W-1:0]));
    end
  end

  // COVERS
  always_comb begin
    if (checking) begin
      cover (full);
      cover (full && taken[OWNER]);
      cover (valid == '1 && slot[0] != slot[1] && slot[1] != slot[OWNER]);
      cover (push && taken != '0);
      cover (taken[OWNER] && took[OWNER] == CNT_W'(DEPTH));
    end
  end

endmodule
