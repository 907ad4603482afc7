// Job table in one single-port RAM, with a read-ahead window per client.
module tgl_job_table
  import tgl_pkg::*;
#(
    parameter int DEPTH = JOB_DEPTH,
    parameter int CLIENTS = 3,  // channel side, RE side, egress (the last one frees entries)
    parameter int AHEAD = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,              // soft reset of the table
    input  logic                          push,
    input  job_desc_t                     push_desc,
    output logic                          full,
    output logic                          empty,
    output logic             [  SLOT_W:0] count,
    output logic             [SLOT_W-1:0] push_slot,
           tgl_job_if.server              client   [CLIENTS]
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int DESC_W = $bits(job_desc_t);
  localparam int AHEAD_W = $clog2(AHEAD + 1);
  localparam int OWNER = CLIENTS - 1;

  // POINTERS
  logic [CNT_W-1:0] head;  // next slot to write, one wrap bit above the index
  logic [CNT_W-1:0] fetch_ptr[CLIENTS];
  logic [CNT_W-1:0] take_ptr[CLIENTS];
  logic [CNT_W-1:0] tail;
  logic [CNT_W-1:0] occupancy;

  // The pointers wrap at CNT_W bits, which is narrower than count when DEPTH is below JOB_DEPTH, so
  // the difference is taken at pointer width before it is widened.
  assign tail = take_ptr[OWNER];
  assign occupancy = head - tail;
  assign count = (SLOT_W + 1)'(occupancy);
  assign full = (occupancy == CNT_W'(DEPTH));
  assign empty = (head == tail);
  assign push_slot = head[PTR_W-1:0];

  // READ-AHEAD WINDOWS
  job_desc_t               window_desc   [CLIENTS]                                    [AHEAD];
  logic      [  PTR_W-1:0] window_slot   [CLIENTS]                                    [AHEAD];
  logic      [AHEAD_W-1:0] window_count  [CLIENTS];
  logic      [AHEAD_W-1:0] window_pending[CLIENTS];  // reads issued, not yet returned
  logic      [CLIENTS-1:0] advance;
  logic      [CLIENTS-1:0] wants;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_io
    assign client[c].valid = (window_count[c] != '0);
    assign client[c].desc = window_desc[c][0];
    assign client[c].slot = SLOT_W'(window_slot[c][0]);
    assign advance[c] = client[c].advance && (window_count[c] != '0);
    assign wants[c] = (fetch_ptr[c] != head)
        && ((window_count[c] + window_pending[c]) < AHEAD_W'(AHEAD));
  end

  // RAM PORT
  logic                       ram_en;
  logic                       ram_we;
  logic [          PTR_W-1:0] ram_addr;
  logic [         DESC_W-1:0] ram_rdata;
  logic [        CLIENTS-1:0] grant;
  logic [        CLIENTS-1:0] grant_q;
  logic [$clog2(CLIENTS)-1:0] rr_next;

  always_comb begin
    logic found;
    int   candidate;
    grant = '0;
    found = 1'b0;
    for (int n = 0; n < CLIENTS; n++) begin
      candidate = int'(rr_next) + n;
      if (candidate >= CLIENTS) candidate = candidate - CLIENTS;
      for (int c = 0; c < CLIENTS; c++) begin
        if (!push && !found && c == candidate && wants[c]) begin
          grant[c] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    ram_en   = push || (grant != '0);
    ram_we   = push;
    ram_addr = head[PTR_W-1:0];
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) ram_addr = fetch_ptr[c][PTR_W-1:0];
    end
  end

  tgl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(DESC_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(push_desc),
      .rdata(ram_rdata)
  );

  // POINTER AND WINDOW UPDATE
  logic [PTR_W-1:0] window_slot_issue[CLIENTS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head <= '0;
      rr_next <= '0;
      grant_q <= '0;
      for (int c = 0; c < CLIENTS; c++) begin
        fetch_ptr[c] <= '0;
        take_ptr[c] <= '0;
        window_count[c] <= '0;
        window_pending[c] <= '0;
      end
    end else begin
      grant_q <= grant;
      if (push) head <= head + 1'b1;
      if (grant != '0) rr_next <= (int'(rr_next) == CLIENTS - 1) ? '0 : rr_next + 1'b1;

      for (int c = 0; c < CLIENTS; c++) begin
        if (grant[c]) fetch_ptr[c] <= fetch_ptr[c] + 1'b1;
        if (advance[c]) take_ptr[c] <= take_ptr[c] + 1'b1;
        window_pending[c] <= window_pending[c] + AHEAD_W'(grant[c]) - AHEAD_W'(grant_q[c]);
        window_count[c]   <= window_count[c] + AHEAD_W'(grant_q[c]) - AHEAD_W'(advance[c]);
      end
    end
  end

  // Data registers of the windows shift on advance and fill at the first free place.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) window_slot_issue[c] <= fetch_ptr[c][PTR_W-1:0];
      if (advance[c]) begin
        for (int a = 0; a < AHEAD - 1; a++) begin
          window_desc[c][a] <= window_desc[c][a+1];
          window_slot[c][a] <= window_slot[c][a+1];
        end
      end
      if (grant_q[c]) begin
        window_desc[c][fill_index(window_count[c], advance[c])] <= job_desc_t'(ram_rdata);
        window_slot[c][fill_index(window_count[c], advance[c])] <= window_slot_issue[c];
      end
    end
  end

  function automatic int fill_index(input logic [AHEAD_W-1:0] held, input logic popped);
    return int'(held) - int'(popped);
  endfunction

endmodule
