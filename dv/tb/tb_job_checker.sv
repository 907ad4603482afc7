module tb_job_checker #(
  parameter int ITER_EN = 0,
  parameter int NUM_PRB = 273,
  parameter int JOB_DEPTH = 512
) (
  input logic         clk,
  input logic         rst_n,
  input logic         s_axil_awvalid,
  input logic         s_axil_awready,
  input logic [11:0]  s_axil_awaddr,
  input logic         s_axil_wvalid,
  input logic         s_axil_wready,
  input logic [31:0]  s_axil_wdata,
  input logic [3:0]   s_axil_wstrb,
  input logic         m_llr_tvalid,
  input logic         m_llr_tready,
  input logic [31:0]  m_llr_tkeep,
  input logic         m_llr_tlast,
  input logic [8:0]   m_llr_tuser
);
  import tb_pkg::fail;

  typedef struct {
    int         res;
    int         bytes;
    logic [7:0] tag;
  } job_t;

  // PORT-LEVEL JOB TABLE
  logic [11:0] aw_queue[$];
  logic [31:0] w_queue[$];
  logic [3:0] strobe_queue[$];
  logic [31:0] shadow_prb;
  logic [31:0] shadow_cfg;
  logic [31:0] shadow_win;
  logic [31:0] shadow_tag;
  bit blocked;  // from SOFT_RESET to RESTART
  job_t table_jobs[$];

  // OUTPUT POSITION
  int re_count;
  int beat_in_re;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic bit descriptor_valid();
    int first = int'(shadow_prb[8:0]);
    int count = int'(shadow_prb[24:16]);
    int layers = int'(shadow_cfg[3:0]);
    int ports = int'(shadow_cfg[8:4]);
    int k = int'(shadow_cfg[19:16]);
    int pass = int'(shadow_cfg[21:20]);
    int symbols = int'(shadow_cfg[31:28]);
    if (count == 0 || first + count > NUM_PRB) return 0;
    if (symbols == 0 || symbols > 14 || layers == 0 || layers > 8 || ports == 0 || ports > 16) return 0;
    if (layers > ports || k == 0 || k > 8 || pass == 3) return 0;
    if ((pass == 1 || pass == 2) && ITER_EN == 0) return 0;
    if ((pass == 1 || pass == 2) && count * 12 * symbols > 2048) return 0;
    return 1;
  endfunction

  task automatic apply_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    case (address)
      12'h008: begin
        if (strobe[0] && data[0]) begin
          blocked = 1;
        end else if (strobe[0] && data[1] && blocked) begin
          blocked = 0;
          table_jobs.delete();
          re_count = 0;
          beat_in_re = 0;
        end
      end
      12'h020: shadow_prb = merge(shadow_prb, data, strobe);
      12'h024: shadow_cfg = merge(shadow_cfg, data, strobe);
      12'h02C: shadow_win = merge(shadow_win, data, strobe);
      12'h030: shadow_tag = merge(shadow_tag, data, strobe);
      12'h034: begin
        if (!blocked && descriptor_valid() && table_jobs.size() < JOB_DEPTH) begin
          job_t job;
          job.res = int'(shadow_prb[24:16]) * 12 * int'(shadow_cfg[31:28]);
          job.bytes = int'(shadow_cfg[3:0]) * 2 * (int'(shadow_cfg[13:12]) + 1);
          job.tag = shadow_tag[7:0];
          table_jobs.push_back(job);
        end
      end
      default: ;
    endcase
  endtask

  // BEAT CHECKS
  function automatic logic [31:0] keep_of(int bytes);
    return bytes >= 32 ? '1 : (32'h1 << bytes) - 1;
  endfunction

  // Blocking assignments throughout, because this is a monitor and nothing else reads its state in the cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      strobe_queue.delete();
      table_jobs.delete();
      shadow_prb = '0;
      shadow_cfg = '0;
      shadow_win = '0;
      shadow_tag = '0;
      blocked = 0;
      re_count = 0;
      beat_in_re = 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_queue.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) begin
        w_queue.push_back(s_axil_wdata);
        strobe_queue.push_back(s_axil_wstrb);
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0)
        apply_write(aw_queue.pop_front(), w_queue.pop_front(), strobe_queue.pop_front());

      if (m_llr_tvalid && m_llr_tready) begin
        if (table_jobs.size() == 0) begin
          fail("m_llr beat with no job in the table");
        end else if (m_llr_tkeep == '0) begin
          if (!m_llr_tlast || !m_llr_tuser[8]) fail("closing beat without tlast and tuser[8]");
          if (m_llr_tuser[7:0] != table_jobs[0].tag) fail("closing beat with another job's tag");
          void'(table_jobs.pop_front());
          re_count = 0;
          beat_in_re = 0;
        end else begin
          automatic job_t job = table_jobs[0];
          automatic int beats_per_re = job.bytes > 32 ? 2 : 1;
          automatic logic [31:0] keep = beat_in_re == 0 ? keep_of(job.bytes) : keep_of(job.bytes - 32);
          if (m_llr_tuser[7:0] != job.tag)
            fail($sformatf("m_llr tag 0x%02h, the oldest job has tag 0x%02h", m_llr_tuser[7:0], job.tag));
          if (m_llr_tkeep != keep)
            fail($sformatf("m_llr tkeep 0x%08h, beat %0d of an RE of %0d LLRs needs 0x%08h", m_llr_tkeep,
                           beat_in_re, job.bytes, keep));
          if (beat_in_re + 1 == beats_per_re) begin
            beat_in_re = 0;
            re_count++;
          end else beat_in_re++;
          if (m_llr_tlast) begin
            if (beat_in_re != 0 || re_count != job.res)
              fail($sformatf("job with tag 0x%02h ended after %0d REs and %0d beats of the next, expected %0d REs",
                             job.tag, re_count, beat_in_re, job.res));
            void'(table_jobs.pop_front());
            re_count = 0;
            beat_in_re = 0;
          end else if (re_count >= job.res) begin
            fail($sformatf("job with tag 0x%02h passed %0d REs without tlast", job.tag, job.res));
          end
        end
      end
    end
  end
endmodule
