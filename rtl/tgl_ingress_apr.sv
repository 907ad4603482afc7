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
    output logic waiting,  // the oldest requested RE waits for its beats
    output logic job_end  // the last RE of a rescore job was answered
);

  localparam int RE_BYTES = MAX_LAYERS * 8;
  localparam int BYTES_W = $clog2(RE_BYTES + 1);
  localparam int RSP_DEPTH = 2;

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

  logic reset;
  logic live;

  assign reset = !rst_n || dp_reset;
  assign live  = rst_n && !dp_reset;

  // REQUEST FIFO
  logic                               req_push;
  logic                               req_pop;
  logic                               head_valid;
  request_t                           req_in;
  request_t                           head;
  logic     [$clog2(REQ_DEPTH+1)-1:0] req_count;

  assign req_push = apr.req_valid && apr.req_ready;
  assign req_in   = '{bytes: apr.req_bytes, last: apr.req_last};

  tgl_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (dp_reset),
      .push     (req_push),
      .push_data(req_in),
      .pop      (req_pop),
      .head     (head),
      .valid    (head_valid),
      .room     (apr.req_ready),
      .count    (req_count)
  );

  // RESPONSE FIFO
  logic                                rsp_room;
  logic                                rsp_push;
  logic                                rsp_pop;
  response_t                           rsp_in;
  response_t                           rsp_head;
  logic      [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  assign rsp_pop = apr.rsp_valid && apr.rsp_ready;
  assign apr.rsp_llr = rsp_head.llr;
  assign apr.rsp_missing = rsp_head.missing;
  assign apr.rsp_error = rsp_head.error;

  tgl_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (dp_reset),
      .push     (rsp_push),
      .push_data(rsp_in),
      .pop      (rsp_pop),
      .head     (rsp_head),
      .valid    (apr.rsp_valid),
      .room     (rsp_room),
      .count    (rsp_count)
  );

  // The FIFO checker bound into tgl_fifo watches both occupancies.
  logic unused_counts;

  assign unused_counts = ^{req_count, rsp_count};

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

  // The tail of a late packet is dropped before the next job's beats, so the job waits on s_apr then too.
  assign waiting = head_valid && !s_apr_tvalid && (((mode == APR_NORMAL) && rsp_room) || (mode == APR_DROP));
  assign job_end = req_pop && head.last;

endmodule
