// Egress: result buffer, layer order restore and the m_llr stream.
module tgl_egress
  import tgl_pkg::*;
#(
    parameter bit ITER_EN = 1'b0,
    parameter int RE_CREDITS_P = RE_CREDITS,  // REs the result buffer holds
    parameter int JOB_DEPTH_P = JOB_DEPTH  // slots of the job table, in push order
) (
    input logic clk,
    input logic rst_n,

    tgl_ctl_if.egress    ctl,
    tgl_res_if.sink      res,
    tgl_iter_res_if.sink rescored,
    tgl_credit_if.egress credit,
    tgl_job_if.client    job,
    tgl_evt_if.egress    evt,

    output logic                   m_llr_tvalid,
    input  logic                   m_llr_tready,
    output logic [     AXIS_W-1:0] m_llr_tdata,
    output logic [AXIS_KEEP_W-1:0] m_llr_tkeep,
    output logic                   m_llr_tlast,
    output logic [    TUSER_W-1:0] m_llr_tuser
);

  localparam int RE_BYTES = MAX_LAYERS * 8;
  localparam int RE_W = RE_BYTES * LLR_W;
  localparam int BYTES_W = $clog2(RE_BYTES + 1);
  localparam int PTR_W = $clog2(RE_CREDITS_P);

  if ((RE_CREDITS_P & (RE_CREDITS_P - 1)) != 0) begin : g_credits_check
    $error("RE_CREDITS_P must be a power of two");
  end

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic               rescore;
    logic [TAG_W-1:0]   tag;
    logic               flag;         // error or erasure
    logic               end_flag;     // framing error flagged on the RE's last beat only
    logic               last_of_job;
    logic [BYTES_W-1:0] bytes;
  } re_meta_t;

  logic reset;

  assign reset = !rst_n || ctl.dp_reset;

  // INPUT SELECT
  // Detection results never wait, so a rescored RE uses the packing logic only in a cycle without
  // one.
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [TAG_W-1:0]   tag;
    logic               last_of_job;
    logic               erasure;
    logic               error;
    logic [LAYER_W-1:0] layers;
    mod_e               modulation;
  } in_fields_t;

  in_fields_t                                  in_sb;
  logic       [    PERM_W-1:0]                 in_perm;
  logic       [MAX_LAYERS-1:0][7:0][LLR_W-1:0] in_llr;
  logic                                        take_rescored;

  always_comb begin
    if (take_rescored) begin
      in_sb = '{
          slot: rescored.sb.slot,
          tag: rescored.sb.tag,
          last_of_job: rescored.sb.last_of_job,
          erasure: rescored.sb.erasure,
          error: rescored.sb.error,
          layers: rescored.sb.layers,
          modulation: rescored.sb.modulation
      };
      in_perm = rescored.perm;
      in_llr = rescored.llr;
    end else begin
      in_sb = '{
          slot: res.sb.slot,
          tag: res.sb.tag,
          last_of_job: res.sb.last_of_job,
          erasure: res.sb.erasure,
          error: res.sb.error,
          layers: res.sb.layers,
          modulation: res.sb.modulation
      };
      in_perm = res.perm;
      in_llr = res.llr;
    end
  end

  // LAYER ORDER
  // Sorted layer k goes to NR layer perm[k]. The inverse is taken by matching, so every NR layer
  // selects the one sorted layer that names it.
  logic     [MAX_LAYERS-1:0][7:0][LLR_W-1:0] nr_llr;
  logic     [   BYTES_W-1:0]                 in_bytes;
  logic     [      RE_W-1:0]                 in_packed;
  re_meta_t                                  in_meta;

  always_comb begin
    nr_llr = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int sorted = 0; sorted < MAX_LAYERS; sorted++) begin
        if (in_perm[3*sorted+:3] == 3'(layer)) nr_llr[layer] |= in_llr[sorted];
      end
    end
  end

  // PACKING
  always_comb begin
    case (in_sb.modulation)
      MOD_QPSK:  in_bytes = BYTES_W'(in_sb.layers) << 1;
      MOD_QAM16: in_bytes = BYTES_W'(in_sb.layers) << 2;
      MOD_QAM64: in_bytes = (BYTES_W'(in_sb.layers) << 2) + (BYTES_W'(in_sb.layers) << 1);
      default:   in_bytes = BYTES_W'(in_sb.layers) << 3;
    endcase
  end

  always_comb begin
    in_packed = '0;
    for (int index = 0; index < RE_BYTES; index++) begin
      logic [LLR_W-1:0] value;
      case (in_sb.modulation)
        MOD_QPSK:  value = index / 2 < MAX_LAYERS ? nr_llr[index/2][index%2] : '0;
        MOD_QAM16: value = index / 4 < MAX_LAYERS ? nr_llr[index/4][index%4] : '0;
        MOD_QAM64: value = index / 6 < MAX_LAYERS ? nr_llr[index/6][index%6] : '0;
        default:   value = nr_llr[index/8][index%8];
      endcase
      if (BYTES_W'(index) < in_bytes && !in_sb.erasure) in_packed[index*LLR_W+:LLR_W] = value;
    end
  end

  assign in_meta = '{
          slot: in_sb.slot,
          rescore: take_rescored,
          tag: in_sb.tag,
          flag: in_sb.error || in_sb.erasure,
          end_flag: take_rescored ? rescored.job_error : res.sb.job_error,
          last_of_job: in_sb.last_of_job,
          bytes: in_bytes
      };

  // INPUT REGISTER
  logic                pack_valid;
  logic     [RE_W-1:0] pack_data;
  re_meta_t            pack_meta;

  always_ff @(posedge clk) begin
    if (reset) begin
      pack_valid <= 1'b0;
    end else begin
      pack_valid <= res.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (res.valid) begin
      pack_data <= in_packed;
      pack_meta <= in_meta;
    end
  end

  // RESULT BUFFER
  // Writes take the port whenever they come, because the input never stalls. A fetch waits for
  // a cycle without a write.
  logic     [ PTR_W:0] write_ptr;
  logic     [ PTR_W:0] fetch_ptr;
  re_meta_t            meta_q       [RE_CREDITS_P];
  logic                fetch;
  logic                bypass;
  logic                fetch_return;
  re_meta_t            fetch_meta;
  logic     [RE_W-1:0] buffer_rdata;

  tgl_ram_sp #(
      .DEPTH(RE_CREDITS_P),
      .WIDTH(RE_W)
  ) u_buffer (
      .clk  (clk),
      .en   (pack_valid || fetch),
      .we   (pack_valid),
      .addr (pack_valid ? write_ptr[PTR_W-1:0] : fetch_ptr[PTR_W-1:0]),
      .wdata(pack_data),
      .rdata(buffer_rdata)
  );

  always_ff @(posedge clk) begin
    if (pack_valid) meta_q[write_ptr[PTR_W-1:0]] <= pack_meta;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      write_ptr <= '0;
      fetch_ptr <= '0;
      fetch_return <= 1'b0;
    end else begin
      if (pack_valid) write_ptr <= write_ptr + 1'b1;
      if (fetch || bypass) fetch_ptr <= fetch_ptr + 1'b1;
      fetch_return <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) fetch_meta <= meta_q[fetch_ptr[PTR_W-1:0]];
  end

  // HOLD REGISTER
  logic                 hold_valid;
  logic                 hold_second;  // the next beat of the held RE is its second
  logic     [ RE_W-1:0] hold_data;
  re_meta_t             hold_meta;
  logic                 hold_two;
  logic                 hold_end;  // the beat loaded now ends the held RE
  logic                 load;
  logic                 load_re;
  logic                 draining;
  logic                 closing_load;
  logic                 m_llr_tvalid_q;
  logic                 job_open;
  logic     [TAG_W-1:0] open_tag;

  assign hold_two = hold_meta.bytes > BYTES_W'(AXIS_KEEP_W);
  assign hold_end = !hold_two || hold_second;
  assign load = (!m_llr_tvalid_q || m_llr_tready) && !draining;
  assign load_re = load && hold_valid;

  // The hold register takes a new RE when it is empty or its last beat loads now, and no fetch is due.
  logic hold_open;
  logic fetch_in_order;
  logic bypass_in_order;

  assign hold_open = !fetch_return && (!hold_valid || (load_re && hold_end)) && !draining;
  assign fetch = !pack_valid && write_ptr != fetch_ptr && hold_open && fetch_in_order;

  // An RE that finds the buffer empty and the hold register free goes straight into the hold register.
  // It is still written to the buffer, and the fetch pointer steps past it, which saves the two cycles of
  // the buffer round trip on the latency path.
  assign bypass = pack_valid && write_ptr == fetch_ptr && hold_open && bypass_in_order;

  // RESCORED REs
  // With the iterative pass, REs reach the hold register from two queues, each in job order. The
  // job table hands out slots in push order, so the next RE to load belongs to the slot after that
  // of the last RE that ended a job, and only the queue whose head carries that slot may load.
  logic                  rescored_valid;
  logic     [  RE_W-1:0] rescored_data;
  re_meta_t              rescored_meta;
  logic                  rescored_load;
  logic                  hold_load;
  logic     [SLOT_W-1:0] hold_load_slot;
  logic                  hold_load_last;

  if (ITER_EN) begin : g_rescored
    logic [SLOT_W-1:0] next_slot;

    assign fetch_in_order = meta_q[fetch_ptr[PTR_W-1:0]].slot == next_slot;
    assign bypass_in_order = pack_meta.slot == next_slot;
    assign take_rescored = rescored.valid && !res.valid && (!rescored_valid || rescored_load);
    assign rescored.ready = take_rescored;
    assign rescored_load = rescored_valid && hold_open && !bypass && !fetch
        && (rescored_meta.slot == next_slot);

    always_ff @(posedge clk) begin
      if (reset) begin
        rescored_valid <= 1'b0;
        next_slot <= '0;
      end else begin
        if (take_rescored) rescored_valid <= 1'b1;
        else if (rescored_load) rescored_valid <= 1'b0;
        if (hold_load && hold_load_last) begin
          next_slot <= (hold_load_slot == SLOT_W'(JOB_DEPTH_P - 1)) ? '0 : hold_load_slot + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (take_rescored) begin
        rescored_data <= in_packed;
        rescored_meta <= in_meta;
      end
    end
  end else begin : g_no_rescored
    logic unused_rescored;

    assign fetch_in_order = 1'b1;
    assign bypass_in_order = 1'b1;
    assign take_rescored = 1'b0;
    assign rescored.ready = 1'b0;
    assign rescored_valid = 1'b0;
    assign rescored_data = '0;
    assign rescored_meta = '0;
    assign rescored_load = 1'b0;
    assign unused_rescored = ^{rescored.valid, rescored.sb, rescored.perm, rescored.llr, rescored.job_error,
                               rescored_valid, hold_load_slot, hold_load_last};
  end

  assign hold_load = fetch_return || bypass || rescored_load;

  // The slot is needed only to order the loads, not once an RE sits in the hold register.
  logic unused_hold_slot;

  assign unused_hold_slot = ^hold_meta.slot;

  always_comb begin
    if (fetch_return) begin
      hold_load_slot = fetch_meta.slot;
      hold_load_last = fetch_meta.last_of_job;
    end else if (bypass) begin
      hold_load_slot = pack_meta.slot;
      hold_load_last = pack_meta.last_of_job;
    end else begin
      hold_load_slot = rescored_meta.slot;
      hold_load_last = rescored_meta.last_of_job;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      hold_valid  <= 1'b0;
      hold_second <= 1'b0;
    end else if (hold_load) begin
      hold_valid  <= 1'b1;
      hold_second <= 1'b0;
    end else if (load_re) begin
      hold_valid  <= !hold_end;
      hold_second <= !hold_end;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_return) begin
      hold_data <= buffer_rdata;
      hold_meta <= fetch_meta;
    end else if (bypass) begin
      hold_data <= pack_data;
      hold_meta <= pack_meta;
    end else if (rescored_load) begin
      hold_data <= rescored_data;
      hold_meta <= rescored_meta;
    end
  end

  // OUTPUT BEAT
  logic                   beat_re_end;
  logic                   beat_closing;
  logic                   beat_rescore;
  logic                   handshake;
  logic                   job_error;  // flags of the REs of the open job already loaded
  logic [    BYTES_W-1:0] beat_bytes;
  logic [AXIS_KEEP_W-1:0] beat_keep;

  assign handshake  = m_llr_tvalid_q && m_llr_tready;

  assign beat_bytes = hold_second ? hold_meta.bytes - BYTES_W'(AXIS_KEEP_W) : hold_meta.bytes;

  always_comb begin
    for (int index = 0; index < AXIS_KEEP_W; index++)
    beat_keep[index] = BYTES_W'(index) < beat_bytes;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      m_llr_tvalid_q <= 1'b0;
      job_error <= 1'b0;
    end else begin
      if (load_re || closing_load) m_llr_tvalid_q <= 1'b1;
      else if (handshake) m_llr_tvalid_q <= 1'b0;
      // A rescored RE's flag comes from its window entry, not from this job's streams.
      if (load_re && hold_end)
        job_error <= hold_meta.last_of_job ? 1'b0 : job_error || (hold_meta.flag && !hold_meta.rescore);
    end
  end

  always_ff @(posedge clk) begin
    if (load_re) begin
      m_llr_tdata <= hold_second ? hold_data[AXIS_W+:AXIS_W] : hold_data[AXIS_W-1:0];
      m_llr_tkeep <= beat_keep;
      m_llr_tlast <= hold_end && hold_meta.last_of_job;
      m_llr_tuser <= {
        hold_meta.flag || (hold_end && (hold_meta.end_flag || (hold_meta.last_of_job && job_error))),
        hold_meta.tag
      };
      beat_re_end <= hold_end;
      beat_closing <= 1'b0;
      beat_rescore <= hold_meta.rescore;
    end else if (closing_load) begin
      m_llr_tdata  <= '0;
      m_llr_tkeep  <= '0;
      m_llr_tlast  <= 1'b1;
      m_llr_tuser  <= {1'b1, open_tag};
      beat_re_end  <= 1'b0;
      beat_closing <= 1'b1;
      beat_rescore <= 1'b0;
    end
  end

  assign m_llr_tvalid = m_llr_tvalid_q && rst_n && !ctl.dp_reset;

  // RETURNS AND EVENTS
  logic re_done;
  logic job_end;

  assign re_done = handshake && beat_re_end && !beat_closing;
  assign job_end = re_done && m_llr_tlast;

  // Rescored REs took no result buffer credit.
  assign credit.give = re_done && !beat_rescore;
  assign evt.re_out = re_done;
  assign evt.job_done = job_end;
  assign job.advance = job_end;

  // The held state of m_llr leaves from a register, like the wait outputs of ingress.
  always_ff @(posedge clk) begin
    if (reset) evt.llr_held <= 1'b0;
    else evt.llr_held <= m_llr_tvalid && !m_llr_tready;
  end

  // DRAIN
  // After drain_req only the presented beat and, for an open job, one closing beat leave.
  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_FLUSH,
    DRAIN_CLOSE,
    DRAIN_DONE
  } drain_e;

  drain_e drain_state;

  assign draining = ctl.drain_req || drain_state != DRAIN_IDLE;
  assign closing_load = drain_state == DRAIN_FLUSH && !m_llr_tvalid_q && job_open;

  always_ff @(posedge clk) begin
    if (reset) begin
      job_open <= 1'b0;
      open_tag <= '0;
    end else if (handshake) begin
      job_open <= !m_llr_tlast;
      open_tag <= m_llr_tuser[TAG_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      drain_state <= DRAIN_IDLE;
    end else begin
      case (drain_state)
        DRAIN_IDLE: if (ctl.drain_req) drain_state <= DRAIN_FLUSH;
        DRAIN_FLUSH: begin
          if (!m_llr_tvalid_q) drain_state <= job_open ? DRAIN_CLOSE : DRAIN_DONE;
        end
        DRAIN_CLOSE: if (handshake) drain_state <= DRAIN_DONE;
        default: drain_state <= DRAIN_DONE;
      endcase
    end
  end

  assign ctl.drain_done = drain_state == DRAIN_DONE;

endmodule
