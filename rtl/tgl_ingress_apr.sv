// A priori port: frames s_apr per rescore job and unpacks the beats of each requested RE.
module tgl_ingress_apr
  import tgl_pkg::*;
#(
    parameter int REQ_DEPTH = 4  // at least the entries the iterative pass reads ahead
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,
    input logic flush,
    input logic drain_req,
    input logic s_apr_tvalid,
    output logic s_apr_tready,
    input logic [AXIS_W-1:0] s_apr_tdata,
    input logic s_apr_tlast,
    tgl_apr_if.ingress apr,
    output logic early_last,
    output logic late_last,
    output logic waiting  // the oldest requested RE waits for its beats
);

  localparam int RE_BYTES = MAX_LAYERS * 8;
  localparam int BYTES_W = $clog2(RE_BYTES + 1);
  localparam int REQ_PTR_W = $clog2(REQ_DEPTH);
  localparam int REQ_CNT_W = REQ_PTR_W + 1;
  localparam int RSP_DEPTH = 2;
  localparam int RSP_CNT_W = $clog2(RSP_DEPTH + 1);

  typedef struct packed {
    logic [BYTES_W-1:0] bytes;
    logic               last;
  } request_t;

  typedef struct packed {
    logic [RE_BYTES-1:0][APR_W-1:0] llr;
    logic                           missing;
    logic                           error;
  } response_t;

  typedef enum logic [1:0] {
    APR_NORMAL,
    APR_ERASE,
    APR_DROP
  } apr_mode_e;

  if ((REQ_DEPTH & (REQ_DEPTH - 1)) != 0) begin : g_req_depth_check
    $error("REQ_DEPTH must be a power of two");
  end

  logic reset;
  logic live;

  assign reset = !rst_n || dp_reset;
  assign live  = rst_n && !dp_reset;

  // REQUEST FIFO
  request_t                 req_q      [REQ_DEPTH];
  logic     [REQ_PTR_W-1:0] req_wr;
  logic     [REQ_PTR_W-1:0] req_rd;
  logic     [REQ_CNT_W-1:0] req_count;
  logic                     req_push;
  logic                     req_pop;
  logic                     head_valid;
  request_t                 head;

  assign apr.req_ready = req_count != REQ_CNT_W'(REQ_DEPTH);
  assign req_push = apr.req_valid && apr.req_ready;
  assign head_valid = req_count != '0;
  assign head = req_q[req_rd];

  always_ff @(posedge clk) begin
    if (reset) begin
      req_wr <= '0;
      req_rd <= '0;
      req_count <= '0;
    end else begin
      if (req_push) req_wr <= req_wr + 1'b1;
      if (req_pop) req_rd <= req_rd + 1'b1;
      req_count <= req_count + REQ_CNT_W'(req_push) - REQ_CNT_W'(req_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (req_push) begin
      req_q[req_wr] <= '{bytes: apr.req_bytes, last: apr.req_last};
    end
  end

  // RESPONSE FIFO
  response_t                 rsp_q     [RSP_DEPTH];
  logic                      rsp_wr;
  logic                      rsp_rd;
  logic      [RSP_CNT_W-1:0] rsp_count;
  logic                      rsp_room;
  logic                      rsp_push;
  logic                      rsp_pop;
  response_t                 rsp_in;

  assign rsp_room = rsp_count != RSP_CNT_W'(RSP_DEPTH);
  assign rsp_pop = apr.rsp_valid && apr.rsp_ready;
  assign apr.rsp_valid = rsp_count != '0;
  assign apr.rsp_llr = rsp_q[rsp_rd].llr;
  assign apr.rsp_missing = rsp_q[rsp_rd].missing;
  assign apr.rsp_error = rsp_q[rsp_rd].error;

  always_ff @(posedge clk) begin
    if (reset) begin
      rsp_wr <= 1'b0;
      rsp_rd <= 1'b0;
      rsp_count <= '0;
    end else begin
      if (rsp_push) rsp_wr <= !rsp_wr;
      if (rsp_pop) rsp_rd <= !rsp_rd;
      rsp_count <= rsp_count + RSP_CNT_W'(rsp_push) - RSP_CNT_W'(rsp_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_push) rsp_q[rsp_wr] <= rsp_in;
  end

  // FRAMING
  apr_mode_e                mode;
  logic                     half;  // first beat of a two-beat RE held
  logic      [  AXIS_W-1:0] first_beat;
  logic                     head_two;
  logic                     beat;
  logic                     drop_beat;
  logic                     re_end;
  logic                     cut;  // TLAST on the first beat of a two-beat RE
  logic                     erase;
  logic      [2*AXIS_W-1:0] re_data;

  assign head_two = head.bytes > BYTES_W'(AXIS_KEEP_W);

  always_comb begin
    s_apr_tready = 1'b0;
    if (live && !drain_req) begin
      if (flush || (mode == APR_DROP)) begin
        s_apr_tready = 1'b1;
      end else if (mode == APR_NORMAL) begin
        s_apr_tready = head_valid && rsp_room;
      end
    end
  end

  assign beat = s_apr_tvalid && s_apr_tready && !flush && (mode == APR_NORMAL);
  assign drop_beat = s_apr_tvalid && s_apr_tready && !flush && (mode == APR_DROP);
  assign re_end = beat && (!head_two || half);
  assign cut = beat && head_two && !half && s_apr_tlast;
  assign erase = (mode == APR_ERASE) && head_valid && rsp_room;

  assign rsp_push = re_end || cut || erase;
  assign req_pop = rsp_push;
  assign re_data = half ? {s_apr_tdata, first_beat} : {{AXIS_W{1'b0}}, s_apr_tdata};

  // Bytes at and above L * Qm are cleared, so the rescore adds no stray a priori term.
  always_comb begin
    for (int index = 0; index < RE_BYTES; index++) begin
      rsp_in.llr[index] = (BYTES_W'(index) < head.bytes) ? re_data[APR_W*index+:APR_W] : '0;
    end
    rsp_in.missing = cut || erase;
    rsp_in.error   = re_end && head.last && !s_apr_tlast;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      mode <= APR_NORMAL;
      half <= 1'b0;
    end else begin
      if (beat && head_two && !half && !s_apr_tlast) begin
        half <= 1'b1;
      end else if (rsp_push) begin
        half <= 1'b0;
      end

      case (mode)
        APR_NORMAL: begin
          if ((re_end || cut) && s_apr_tlast && !head.last) begin
            mode <= APR_ERASE;
          end else if (re_end && head.last && !s_apr_tlast) begin
            mode <= APR_DROP;
          end
        end
        APR_ERASE: begin
          if (erase && head.last) mode <= APR_NORMAL;
        end
        default: begin
          if (drop_beat && s_apr_tlast) mode <= APR_NORMAL;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (beat && !half) first_beat <= s_apr_tdata;
  end

  // EVENTS
  always_ff @(posedge clk) begin
    if (reset) begin
      early_last <= 1'b0;
      late_last  <= 1'b0;
    end else begin
      early_last <= cut || (re_end && s_apr_tlast && !head.last);
      late_last  <= re_end && head.last && !s_apr_tlast;
    end
  end

  assign waiting = head_valid && (mode == APR_NORMAL) && rsp_room && !s_apr_tvalid;

endmodule
