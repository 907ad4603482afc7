// Context readback: decodes CTX_ADDR, waits for a free memory port and returns one word.
module tgl_ctx_readback
  import tgl_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int NUM_BANKS = tgl_pkg::NUM_BANKS,
    parameter int NUM_PRB   = tgl_pkg::NUM_PRB,
    // verilator lint_on VARHIDDEN
    parameter int LR_EN     = 0,
    parameter int CTX_W     = 10,
    parameter int ROT_AW    = 15,
    parameter int XFORM_AW  = 13,
    parameter int LLR_REC_W = 64,
    parameter int BANKS     = 2
) (
    input logic clk,
    input logic rst_n,
    input logic dp_reset,

    tgl_rb_if.ctx rb,

    // STATE QUERY
    output logic                    query_bank,
    output logic       [ PRB_W-1:0] query_prb,
    input  ctx_state_e              query_state,
    input  logic       [SLOT_W-1:0] query_owner,

    // PORT USE
    input logic [BANKS-1:0] rot_busy,
    input logic             rot_we,
    input logic             rot_wbank,
    input logic [      3:0] tree_read,
    input logic             tree_we,
    input logic [      1:0] tree_wgroup,
    input logic             llr_read,
    input logic             llr_we,
    input logic [BANKS-1:0] xform_busy,
    input logic             xform_we,
    input logic             xform_wbank,
    input logic             tinv_we,

    // MEMORY READS
    output logic                rot_issue,
    output logic                tree_issue,
    output logic                llr_issue,
    output logic                xform_issue,
    output logic                tinv_issue,
    output logic [  ROT_AW-1:0] rot_addr,
    output logic [   CTX_W-1:0] ctx,
    output logic [XFORM_AW-1:0] xform_addr,   // T or Tinv word
    output logic [         7:0] word,         // low byte of the word index

    // READ DATA
    input logic [   PREP_W-1:0] rot_rdata,
    input logic [         31:0] tree_word  [MAX_LEVELS / 4],
    input logic [   PREP_W-1:0] xform_rdata,
    input logic [   PREP_W-1:0] tinv_rdata,
    input logic [LLR_REC_W-1:0] llr_record
);

  localparam int BASE_W = $bits(llr_base_t);

  typedef enum logic [2:0] {
    RB_IDLE,
    RB_WAIT,
    RB_PORT,
    RB_READ,
    RB_ACK
  } rb_state_e;

  typedef enum logic [2:0] {
    RB_NONE,
    RB_ROT,
    RB_TREE,
    RB_LLR,
    RB_XFORM,
    RB_TINV
  } rb_target_e;

  localparam logic [3:0] RB_FIELD_ROWS = 4'd0;
  localparam logic [3:0] RB_FIELD_TREE = 4'd1;
  localparam logic [3:0] RB_FIELD_LLR = 4'd2;
  localparam logic [3:0] RB_FIELD_ROT = 4'd3;
  localparam logic [3:0] RB_FIELD_TINV = 4'd4;
  localparam logic [3:0] RB_FIELD_STATUS = 4'd5;
  localparam logic [3:0] RB_FIELD_STATE = 4'hF;
  localparam int RB_T_FIRST = 16;  // field 2 word of T[0][0] and T[0][1]
  localparam int RB_T_WORDS = MAX_LEVELS * MAX_LEVELS / 2;

  rb_state_e                 rb_state;
  rb_target_e                rb_target;
  logic       [  ROT_AW-1:0] rb_rot_addr;
  logic       [   CTX_W-1:0] rb_ctx;
  logic       [XFORM_AW-1:0] rb_xform_addr;
  logic       [         3:0] rb_field;
  logic       [        11:0] rb_word;
  logic       [        31:0] rb_data_q;
  logic                      rb_free;
  logic                      rb_issue;

  logic                      rb_req_bank;
  logic       [   PRB_W-1:0] rb_req_prb;
  logic       [         3:0] rb_req_field;
  logic       [        11:0] rb_req_word;
  logic       [        11:0] rb_req_t_word;  // word within the T or Tinv block
  logic                      rb_req_in_range;
  logic       [   CTX_W-1:0] rb_req_ctx;
  rb_target_e                rb_req_target;
  logic       [         4:0] rb_req_beat;
  logic       [         2:0] rb_req_xform_word;
  logic       [        31:0] rb_req_word_now;  // answer that needs no memory
  logic       [        31:0] rb_state_word;

  // REQUEST DECODE
  assign rb_req_prb = rb.addr[PRB_W-1:0];
  assign rb_req_bank = rb.addr[9];
  assign rb_req_field = rb.addr[15:12];
  assign rb_req_word = rb.addr[27:16];
  assign rb_req_in_range = int'(rb_req_bank) < NUM_BANKS && int'(rb_req_prb) < NUM_PRB;
  assign rb_req_ctx = CTX_W'(int'(rb_req_prb) + (rb_req_bank ? NUM_PRB : 0));
  assign rb_req_t_word = rb_req_field == RB_FIELD_LLR ? rb_req_word - 12'(RB_T_FIRST) : rb_req_word;

  assign query_bank = rb_req_bank;
  assign query_prb = rb_req_prb;

  // Words that hold no stored bit, and T and Tinv of a build without the reduction, are answered
  // without a memory access.
  always_comb begin
    rb_req_target = RB_NONE;
    rb_req_beat = '0;
    rb_req_xform_word = '0;
    rb_req_word_now = '0;
    if (rb_req_in_range) begin
      case (rb_req_field)
        RB_FIELD_ROWS: begin
          if (rb_req_word < 12'(MAX_LEVELS * MAX_LEVELS)) rb_req_target = RB_ROT;
          rb_req_beat = {1'b0, rb_req_word[7:4]};
        end
        RB_FIELD_TREE: begin
          if (rb_req_word < 12'(MAX_LEVELS * MAX_LEVELS) &&
              (rb_req_word[3:0] < rb_req_word[7:4] || rb_req_word[3:0] == 4'd15)) begin
            rb_req_target = RB_TREE;
          end
        end
        RB_FIELD_LLR, RB_FIELD_TINV: begin
          if (rb_req_field == RB_FIELD_LLR && rb_req_word < 12'd3) begin
            rb_req_target = RB_LLR;
          end else if ((rb_req_field == RB_FIELD_TINV || rb_req_word >= 12'(RB_T_FIRST)) &&
                       rb_req_t_word < 12'(RB_T_WORDS)) begin
            // Word 8i + b holds entries 2b and 2b + 1 of row i, which sits in memory word i / 2.
            if (LR_EN != 0) begin
              rb_req_target = rb_req_field == RB_FIELD_TINV ? RB_TINV : RB_XFORM;
              rb_req_xform_word = rb_req_t_word[6:4];
            end else if (rb_req_t_word[6:4] == rb_req_t_word[2:0]) begin
              rb_req_word_now = 32'd1 << (16 * rb_req_t_word[3]);
            end
          end
        end
        RB_FIELD_ROT: begin
          if (rb_req_word < 12'(2 * MAX_LEVELS)) rb_req_target = RB_ROT;
          rb_req_beat = rb_req_word < 12'(MAX_LEVELS) ? 5'(ROT_BEAT_DISP) : 5'(ROT_BEAT_RECIP);
        end
        RB_FIELD_STATUS: begin
          if (LR_EN != 0 && rb_req_word == '0) rb_req_target = RB_LLR;
        end
        RB_FIELD_STATE: begin
          if (rb_req_word == '0) rb_req_word_now = rb_state_word;
        end
        default: rb_req_target = RB_NONE;
      endcase
    end
  end

  // PORT WAIT
  always_comb begin
    case (rb_target)
      RB_ROT:  rb_free = !rot_busy[rb_rot_addr[0]] && !(rot_we && rot_wbank == rb_rot_addr[0]);
      RB_TREE: rb_free = !tree_read[rb_word[7:6]] && !(tree_we && tree_wgroup == rb_word[7:6]);
      RB_LLR:  rb_free = !llr_read && !llr_we;
      RB_XFORM: begin
        rb_free = !xform_busy[rb_xform_addr[0]] && !(xform_we && xform_wbank == rb_xform_addr[0]);
      end
      RB_TINV: rb_free = !tinv_we;
      default: rb_free = 1'b1;
    endcase
  end

  assign rb_issue = rb_state == RB_WAIT && rb_target != RB_NONE && rb_free;

  // The rotation memory answers one cycle later than the others, behind its port register.
  always_ff @(posedge clk) begin
    if (!rst_n || dp_reset) begin
      rb_state <= RB_IDLE;
    end else begin
      case (rb_state)
        RB_IDLE: if (rb.req) rb_state <= RB_WAIT;
        RB_WAIT: begin
          if (rb_target == RB_NONE) rb_state <= RB_ACK;
          else if (rb_free) rb_state <= rb_target == RB_ROT ? RB_PORT : RB_READ;
        end
        RB_PORT: rb_state <= RB_READ;
        RB_READ: rb_state <= RB_ACK;
        default: rb_state <= RB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rb_state == RB_IDLE && rb.req) begin
      rb_target <= rb_req_target;
      rb_ctx <= rb_req_ctx;
      rb_rot_addr <= ROT_AW'(rb_req_ctx) * ROT_AW'(ROT_BEATS) + ROT_AW'(rb_req_beat);
      rb_xform_addr <= {rb_req_ctx, rb_req_xform_word};
      rb_field <= rb_req_field;
      rb_word <= rb_req_field == RB_FIELD_LLR && rb_req_word >= 12'(RB_T_FIRST) ?
          rb_req_t_word : rb_req_word;
    end
  end

  assign rb.ack = rb_state == RB_ACK;
  assign rb.data = rb_data_q;

  // MEMORY READS
  assign rot_issue = rb_issue && rb_target == RB_ROT;
  assign tree_issue = rb_issue && rb_target == RB_TREE;
  assign llr_issue = rb_issue && rb_target == RB_LLR;
  assign xform_issue = rb_issue && rb_target == RB_XFORM;
  assign tinv_issue = rb_issue && rb_target == RB_TINV;
  assign rot_addr = rb_rot_addr;
  assign ctx = rb_ctx;
  assign xform_addr = rb_xform_addr;
  assign word = rb_word[7:0];

  // READBACK DATA
  // The state word is captured with the request, since the state vector sits in flops.
  assign rb_state_word = {7'd0, query_owner, 14'd0, 2'(query_state)};

  llr_base_t   llr_base;
  lll_status_t rb_status;
  logic        unused_error;  // the error flag has no readback word

  assign llr_base = llr_record[BASE_W-1:0];
  assign unused_error = llr_base.error;

  if (LR_EN != 0) begin : g_rb_status
    assign rb_status = llr_record[LLR_REC_W-1:BASE_W];
  end else begin : g_rb_no_status
    assign rb_status = '0;
  end

  always_ff @(posedge clk) begin
    if (rb_state == RB_IDLE && rb.req) begin
      rb_data_q <= rb_req_word_now;
    end else if (rb_state == RB_READ) begin
      rb_data_q <= '0;
      case (rb_target)
        RB_ROT: begin
          if (rb_field == RB_FIELD_ROWS) begin
            rb_data_q <= rot_rdata[32*rb_word[3:0]+:32];
          end else if (rb_word < 12'(MAX_LEVELS)) begin
            rb_data_q <= {16'd0, rot_rdata[DATA_W*rb_word[3:0]+:DATA_W]};
          end else begin
            rb_data_q <= 32'(rot_rdata[RECIP_W*rb_word[3:0]+:RECIP_W]);
          end
        end
        RB_TREE:  rb_data_q <= tree_word[rb_word[7:6]];
        RB_XFORM: rb_data_q <= xform_rdata[32*rb_word[3:0]+:32];
        RB_TINV:  rb_data_q <= tinv_rdata[32*rb_word[3:0]+:32];
        default: begin
          if (rb_field == RB_FIELD_STATUS) begin
            rb_data_q <= 32'({
              rb_status.degenerate, rb_status.overflow, rb_status.cap_reached, rb_status.swaps
            });
          end else begin
            case (rb_word[1:0])
              2'd0: rb_data_q <= 32'(llr_base.perm);
              2'd1: rb_data_q <= 32'(llr_base.sigma2);
              default: rb_data_q <= 32'(llr_base.inv_s2);
            endcase
          end
        end
      endcase
    end
  end

endmodule
