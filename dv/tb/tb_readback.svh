// Context readback through CTX_ADDR, CTX_DATA and CTX_STATE, driven by the readback lines of a host script.
class tb_readback;
  tb_host host;
  tb_source ch;
  tb_source re;
  tb_ldpc apr;
  tb_scoreboard scoreboard;
  virtual tb_sys_if sys;
  int fetch_limit = 64;  // cycles from the AR handshake to RVALID while detection loads contexts
  longint poll_timeout = 60000;
  localparam logic [31:0] NoTag = '1;
  localparam logic [31:0] NeverOwned = 32'hFFFF_FFFE;  // owner slot 0, no owner since reset

  // JOB SLOTS
  int slot[int];  // tag to the table slot read from JOB_LAST after its push

  // FIGURES
  longint reads;
  longint unchecked_reads;
  longint llr_reread_cycles[$];  // AR cycle of every LLR re-read
  longint latency_sum;
  int latency_max;
  longint latency_histogram[int];
  longint read_cycles[$];  // AR cycle of every timed read of the phase
  int races;
  int races_same_cycle;
  int phase = -1;

  // REMEMBERED WORDS
  logic [31:0] read_value[logic [31:0]];  // CTX_DATA as read, by CTX_ADDR
  logic [31:0] expected_value[logic [31:0]];
  logic [31:0] expected_mask[logic [31:0]];
  logic [31:0] reference[$];  // CTX_ADDR values of the reference context, re-read while another is BUSY

  // LLR WORDS TO RE-READ, from the CTX lines of the script
  int llr_repeats;
  logic [31:0] llr_value[logic [31:0]];
  logic [31:0] llr_mask[logic [31:0]];

  // STREAM HOLDS, index 0 for s_ch, 1 for s_re and 2 for s_apr
  longint hold_base[3];
  longint hold_target[3];
  bit hold_active[3];
  int hold_phase[3] = '{-1, -1, -1};

  function new(tb_host host, tb_source ch, tb_source re, tb_ldpc apr, tb_scoreboard scoreboard,
               virtual tb_sys_if sys);
    this.host = host;
    this.ch = ch;
    this.re = re;
    this.apr = apr;
    this.scoreboard = scoreboard;
    this.sys = sys;
  endfunction

  task automatic run(host_cmd_t command, int script_phase);
    if (script_phase != phase) begin
      phase = script_phase;
      read_cycles.delete();
    end
    case (command.op)
      "SLOT": read_slot(int'(command.arg0));
      "HOLD_CH": hold(0, longint'(command.arg0));
      "HOLD_RE": hold(1, longint'(command.arg0));
      "HOLD_APR": hold(2, longint'(command.arg0));
      "RELEASE_CH": release_hold(0);
      "RELEASE_RE": release_hold(1);
      "RELEASE_APR": release_hold(2);
      "CTX": ctx_word(command.arg0, command.arg1, command.arg2);
      "CTX_READY": ctx_ready(command.arg0);
      "CTX_STATE": ctx_state(command.arg0, int'(command.arg1), command.arg2);
      "CTX_WATCH": ctx_watch(command.arg0, command.arg1, command.arg2);
      "CTX_REFERENCE": set_reference(command.arg0);
      "CTX_RACE": ctx_race(command.arg0, command.arg1);
      "READBACK_REACH": reach(int'(command.arg0));
      default: fail($sformatf("readback: command %s not known", command.op));
    endcase
  endtask

  static function automatic string where(logic [31:0] address);
    return $sformatf("bank %0d PRB %0d field %0d word %0d", address[9], address[8:0], address[15:12], address[27:16]);
  endfunction

  static function automatic string context_name(logic [31:0] address);
    return $sformatf("bank %0d PRB %0d", address[9], address[8:0]);
  endfunction

  task automatic read_slot(int tag);
    logic [31:0] value;
    host.read_value(REG_JOB_LAST, value);
    if (!value[31])
      fail($sformatf("readback: JOB_LAST 0x%08h after the push of tag %0d shows no accepted job", value, tag));
    slot[tag] = int'(value[8:0]);
  endtask

  // TIMED READ
  // Every read of CTX_DATA and CTX_STATE must raise RVALID within the fetch limit of its AR handshake.
  task automatic timed_read(logic [11:0] address, output logic [31:0] data, input string what,
                            input int ar_delay = -1);
    logic [1:0] response;
    int latency;
    host.read(address, data, response, ar_delay);
    latency = int'(host.first_rvalid_cycle - host.last_ar_cycle);
    reads++;
    latency_sum += longint'(latency);
    latency_histogram[latency]++;
    read_cycles.push_back(host.last_ar_cycle);
    if (latency > latency_max) latency_max = latency;
    if (response !== RESP_OKAY) fail($sformatf("readback: %s answered %b", what, response));
    if (latency > fetch_limit)
      fail($sformatf("readback: %s took %0d cycles from its AR handshake at cycle %0d to RVALID, the limit is %0d",
                     what, latency, host.last_ar_cycle, fetch_limit));
  endtask

  task automatic ctx_word(logic [31:0] address, logic [31:0] expected, logic [31:0] mask);
    logic [31:0] data;
    host.write_check(REG_CTX_ADDR, address);
    timed_read(REG_CTX_DATA, data, {"CTX_DATA of ", where(address)});
    read_value[address] = data;
    expected_value[address] = expected;
    expected_mask[address] = mask;
    if ((data & mask) !== (expected & mask))
      fail($sformatf("readback: CTX_DATA of %s gave 0x%08h, expected 0x%08h under mask 0x%08h", where(address), data,
                     expected, mask));
  endtask

  // REDUCTION CONDITIONS FROM THE READBACK
  // The size and Lovasz conditions are checked on R as the readback gives it, with the exemptions of the numerics note.
  // R is not read directly, so every entry is recovered as the range of codes that agree with the words read:
  // * R[i][i] is every code v of [0, 32767] with recip(v, 10, 14, 24) equal to recip_i (field 3, word 16 + i)
  //   and usat(rnd(v^2, 12), 16) equal to r2[i] (field 1, word 16i + 15). No such code is a failure. Codes 0
  //   and 1 read alike.
  // * R[j][k] for j < k is every integer x with rnd(x recip_j, 13) = nr[j][k] (field 1, word 16k + j), which is
  //   nr 2^13 - 2^12 <= x recip_j < nr 2^13 + 2^12. A saturated nr leaves its side open to the 16-bit range.
  //   A zero diagonal has the largest recip, so its row is recovered the same way.
  // A condition fails only when it fails for every R in these ranges: the size condition with the least
  // |R[j][k]| against the greatest R[j][j], and Lovasz with the least R[k-1][k-1] against the greatest
  // |R[k-1][k]| and R[k][k]. Each range is one code wide for a diagonal below 2048 codes, so the check loses
  // almost nothing to the formats.
  localparam int RecipInBits = 10;
  localparam int RecipOutBits = 14;
  localparam int RecipWidth = 24;
  localparam longint RMax = 32767;
  bit check_conditions;  // check the conditions on every imaged context of a build with the reduction
  bit overflow_allowed = 1;  // with 0, OVERFLOW in the status word of an imaged context fails
  bit cap_allowed = 1;  // with 0, CAP fails
  bit singular_allowed = 1;  // with 0, a context that counts as singular fails
  longint diagonal_low[longint];  // by recip value, the least and greatest code that gives it
  longint diagonal_high[longint];
  int contexts_conditioned;
  int contexts_transformed;  // imaged contexts with T Tinv checked

  // recip() of the numerics note, Shared arithmetic
  static function automatic longint recip(longint value, int frac_in, int frac_out, int width);
    longint m;
    longint x;
    longint limit = (longint'(1) << width) - 1;
    int lead = 0;
    int index;
    int shift;
    if (value == 0) return limit;
    while ((value >> (lead + 1)) != 0) lead++;
    m = (lead >= 15) ? value >> (lead - 15) : value << (15 - lead);
    index = int'((m >> 9) & 63);
    x = ((longint'(1) << 23) + (129 + 2 * index) / 2) / (129 + 2 * index);
    repeat (2) begin
      longint e = (m * x) >> 15;
      x = (x * ((longint'(1) << 17) - e)) >> 16;
      if (x > (longint'(1) << 17) - 1) x = (longint'(1) << 17) - 1;
      if (x < 0) x = 0;
    end
    shift = frac_in + frac_out - lead - 16;
    x = (shift >= 0) ? x << shift : x >> -shift;
    return x > limit ? limit : x;
  endfunction

  function automatic void build_recip_table();
    for (longint v = 0; v <= RMax; v++) begin
      longint value = recip(v, RecipInBits, RecipOutBits, RecipWidth);
      if (!diagonal_low.exists(value)) diagonal_low[value] = v;
      diagonal_high[value] = v;
    end
  endfunction

  function automatic bit word_read(logic [31:0] address, output logic [31:0] value);
    value = '0;
    if (!read_value.exists(address)) begin
      fail($sformatf("readback: %s was not read before the conditions check", where(address)));
      return 0;
    end
    value = read_value[address];
    return 1;
  endfunction

  static function automatic longint ceil_div(longint numerator, longint denominator);
    return (numerator >= 0) ? (numerator + denominator - 1) / denominator : -((-numerator) / denominator);
  endfunction

  // T AND T^-1 FROM THE READBACK
  // Field 2 word 16 + 8i + b holds T[i][2b] and T[i][2b+1], and field 4 word 8i + b the same of Tinv. Both stay
  // within [-TRANSFORM_MAX, TRANSFORM_MAX], are the identity past the job's levels and give T Tinv = I exactly.
  function automatic bit check_transform(logic [31:0] base, int layers);
    int n = 2 * layers;
    longint t[16][16];
    longint tinv[16][16];
    logic [31:0] status;
    logic [31:0] word;
    int failures = 0;

    base = base & 32'h0000_03FF;
    if (!word_read(base | (32'(5) << 12), status)) return 0;
    for (int i = 0; i < 16; i++)
      for (int b = 0; b < 8; b++) begin
        if (!word_read(base | (32'(2) << 12) | (32'(16 + 8 * i + b) << 16), word)) return 0;
        t[i][2*b] = longint'($signed(word[15:0]));
        t[i][2*b+1] = longint'($signed(word[31:16]));
        if (!word_read(base | (32'(4) << 12) | (32'(8 * i + b) << 16), word)) return 0;
        tinv[i][2*b] = longint'($signed(word[15:0]));
        tinv[i][2*b+1] = longint'($signed(word[31:16]));
      end

    for (int i = 0; i < 16; i++)
      for (int j = 0; j < 16; j++) begin
        if (t[i][j] < -TRANSFORM_MAX || tinv[i][j] < -TRANSFORM_MAX) begin
          failures++;
          fail($sformatf("readback: %s T[%0d][%0d] = %0d or Tinv = %0d outside [-%0d, %0d]", context_name(base), i,
                         j, t[i][j], tinv[i][j], TRANSFORM_MAX, TRANSFORM_MAX));
        end
        if ((i >= n || j >= n) && (t[i][j] != longint'(i == j) || tinv[i][j] != longint'(i == j))) begin
          failures++;
          fail($sformatf("readback: %s T[%0d][%0d] = %0d and Tinv = %0d past level %0d, expected the identity",
                         context_name(base), i, j, t[i][j], tinv[i][j], n));
        end
      end

    for (int i = 0; i < 16; i++)
      for (int j = 0; j < 16; j++) begin
        longint product = 0;
        for (int m = 0; m < 16; m++) product += t[i][m] * tinv[m][j];
        if (product != longint'(i == j)) begin
          failures++;
          fail($sformatf("readback: %s (T Tinv)[%0d][%0d] = %0d, status 0x%03h", context_name(base), i, j, product,
                         status[10:0]));
        end
      end
    contexts_transformed++;
    return failures == 0;
  endfunction

  function automatic void check_reduction(logic [31:0] base, int layers);
    int n = 2 * layers;
    logic [31:0] status;
    logic [31:0] word;
    longint rho[16];
    longint low[16][16];  // recovered range of R[i][k], i <= k
    longint high[16][16];
    bit cap;
    bit group_dropped;  // CAP with OVERFLOW
    bit singular;
    bit excused;  // singular with DEGENERATE or OVERFLOW
    bit transform_ok;
    int failures = 0;

    base = base & 32'h0000_03FF;
    if (!word_read(base | (32'(5) << 12), status)) return;
    if (n < 2 || n > 16) return;
    cap = status[8];
    if (!overflow_allowed && status[9])
      fail($sformatf("readback: %s reads OVERFLOW in its status 0x%03h", context_name(base), status[10:0]));
    if (!cap_allowed && cap)
      fail($sformatf("readback: %s reads CAP in its status 0x%03h", context_name(base), status[10:0]));
    transform_ok = check_transform(base, layers);
    if (diagonal_low.size() == 0) build_recip_table();

    // EXEMPTIONS
    // A singular basis excuses both conditions when the status reads DEGENERATE or OVERFLOW. CAP excuses the
    // Lovasz condition, and with OVERFLOW as well the size condition, because a final group that was not made
    // shows only that way. A d saturated under CAP reads the same, so its size condition goes unchecked here.
    // The verdict comes from the reduction monitor, which judges the QR's R on its way into the reduction.
    if (!singular_verdict.exists(int'(base[9:0]))) begin
      fail($sformatf("readback: %s has no singular verdict from the reduction monitor", context_name(base)));
      return;
    end
    singular = singular_verdict[int'(base[9:0])];
    if (!singular_allowed && singular)
      fail($sformatf("readback: %s counts as singular, which this test does not allow", context_name(base)));
    excused = singular && (status[10] || status[9]);
    group_dropped = cap && status[9];

    // DIAGONAL
    for (int i = 0; i < n; i++) begin
      longint r2;
      longint found_low = -1;
      longint found_high = -1;
      if (!word_read(base | (32'(3) << 12) | (32'(16 + i) << 16), word)) return;
      rho[i] = longint'(word[23:0]);
      if (!word_read(base | (32'(1) << 12) | (32'(16 * i + 15) << 16), word)) return;
      r2 = longint'(word[15:0]);
      if (diagonal_low.exists(rho[i]))
        for (longint v = diagonal_low[rho[i]]; v <= diagonal_high[rho[i]]; v++) begin
          longint square = (v * v + 2048) >> 12;
          if (recip(v, RecipInBits, RecipOutBits, RecipWidth) != rho[i] || (square > 65535 ? 65535 : square) != r2)
            continue;
          if (found_low < 0) found_low = v;
          found_high = v;
        end
      if (found_low < 0) begin
        fail($sformatf("readback: %s level %0d, recip 0x%06h and r2 0x%04h fit no diagonal of R",
                       context_name(base), i, rho[i], r2));
        return;
      end
      low[i][i] = found_low;
      high[i][i] = found_high;
    end

    // ABOVE THE DIAGONAL
    for (int k = 1; k < n; k++)
      for (int j = 0; j < k; j++) begin
        longint nr;
        if (!word_read(base | (32'(1) << 12) | (32'(16 * k + j) << 16), word)) return;
        nr = longint'($signed(word[15:0]));
        low[j][k] = -RMax - 1;
        high[j][k] = RMax;
        if (nr != -32768) low[j][k] = ceil_div(nr * 8192 - 4096, rho[j]);
        if (nr != 32767) high[j][k] = ceil_div(nr * 8192 + 4096, rho[j]) - 1;
        if (low[j][k] < -RMax - 1) low[j][k] = -RMax - 1;
        if (high[j][k] > RMax) high[j][k] = RMax;
        if (low[j][k] > high[j][k]) begin
          fail($sformatf("readback: %s nr[%0d][%0d] = %0d with recip_%0d 0x%06h fits no entry of R", context_name(base),
                         j, k, nr, j, rho[j]));
          failures++;
        end
      end
    if (failures != 0) return;

    // SIZE
    if (!excused && !group_dropped)
      for (int j = 0; j < n; j++) begin
        for (int k = j + 1; k < n; k++) begin
          longint least = (low[j][k] > 0) ? low[j][k] : (high[j][k] < 0) ? -high[j][k] : 0;
          // |R[j][k]| <= R[j][j] / 2 + 2^-6 R[j][j] + 2, times 64
          if (64 * least > 33 * high[j][j] + 128) begin
            failures++;
            fail($sformatf({"readback: %s size condition fails, |R[%0d][%0d]| >= %0d with R[%0d][%0d] <= %0d (%.2f ",
                            "times R[%0d][%0d]), status 0x%03h"}, context_name(base), j, k, least, j, j, high[j][j],
                           real'(least) / real'(high[j][j]), j, j, status[10:0]));
          end
        end
      end

    // LOVASZ
    if (!cap && !excused)
      for (int k = 1; k < n; k++) begin
        longint b = low[k-1][k-1];
        longint a = (-low[k-1][k] > high[k-1][k]) ? -low[k-1][k] : high[k-1][k];
        longint c = high[k][k];
        // 3 b^2 <= 4 (a^2 + c^2) + b^2 / 64 + 256, times 64
        if (192 * b * b > 256 * (a * a + c * c) + b * b + 16384) begin
          failures++;
          fail($sformatf({"readback: %s Lovasz condition fails at k = %0d, R[k-1][k-1] >= %0d, |R[k-1][k]| <= %0d, ",
                          "R[k][k] <= %0d, status 0x%03h"}, context_name(base), k, b, a, c, status[10:0]));
        end
      end
    contexts_conditioned++;
    note($sformatf({"readback: %s, %0d levels, status 0x%03h, singular %0b, T Tinv, size and Lovasz checked on the ",
                    "readback with %0d failures"}, context_name(base), n, status[10:0], singular,
                   failures + int'(!transform_ok)));
  endfunction

  // LLR AND TREE WORD RE-READS
  // Words 0 to 2 of field 2 sit in the LLR memory, which a consumer load reads once per PRB run, and word 16l + 15
  // of field 1 sits in the tree memory of level l, which the tree loads read level by level. When a CTX_READY
  // line finds its context READY, each of these words is read again with the AR delay stepped from 0 to 7, so the
  // fetches spread over the cycles around the load reads. The values are those of the script's CTX lines.
  function automatic void plan_llr_rereads(const ref host_cmd_t commands[$], input int repeats);
    llr_repeats = repeats;
    foreach (commands[i])
      if (commands[i].op == "CTX" && ((commands[i].arg0[15:12] == 2 && commands[i].arg0[27:16] < 3) ||
          (commands[i].arg0[15:12] == 1 && commands[i].arg0[19:16] == 4'd15 && commands[i].arg0[27:24] == '0)))
      begin
        llr_value[commands[i].arg0] = commands[i].arg1;
        llr_mask[commands[i].arg0] = commands[i].arg2;
      end
  endfunction

  task automatic reread_llr(logic [31:0] base);
    logic [31:0] data;
    for (int word = 0; word < 3 + 16; word++) begin  // three LLR words, then the tree word of each level
      logic [31:0] address = (word < 3) ? (base & 32'h0000_03FF) | (32'(2) << 12) | (32'(word) << 16) :
          (base & 32'h0000_03FF) | (32'(1) << 12) | (32'(16 * (word - 3) + 15) << 16);
      int repeats = (word < 3) ? llr_repeats : 8;
      if (!llr_value.exists(address)) begin
        fail($sformatf("readback: no CTX line of the script gives %s to re-read", where(address)));
        continue;
      end
      host.write_check(REG_CTX_ADDR, address);
      for (int i = 0; i < repeats; i++) begin
        timed_read(REG_CTX_DATA, data, {"CTX_DATA re-read of ", where(address)}, i % 8);
        if (word < 3) llr_reread_cycles.push_back(host.last_ar_cycle);
        if ((data & llr_mask[address]) !== (llr_value[address] & llr_mask[address]))
          fail($sformatf("readback: re-read %0d of %s gave 0x%08h, expected 0x%08h under mask 0x%08h", i,
                         where(address), data, llr_value[address], llr_mask[address]));
      end
    end
  endtask

  // STATE AND OWNER
  // CTX_STATE and field 15 word 0 give the same word. A FREE context shows its last owner, or slot 0 when it has
  // had none since reset.
  function automatic bit owner_known(logic [31:0] tag);
    if (tag == NeverOwned || slot.exists(int'(tag))) return 1;
    fail($sformatf("readback: tag %0d has no recorded slot", tag));
    return 0;
  endfunction

  function automatic int owner_slot(logic [31:0] tag);
    return tag == NeverOwned ? 0 : slot[int'(tag)];
  endfunction

  task automatic ctx_state(logic [31:0] address, int state, logic [31:0] tag);
    logic [31:0] base = address & 32'h0000_03FF;
    logic [31:0] expected;
    logic [31:0] value;
    if (!owner_known(tag)) return;
    expected = 32'(state) | (32'(owner_slot(tag)) << 16);
    host.write_check(REG_CTX_ADDR, base | (32'(15) << 12));
    timed_read(REG_CTX_STATE, value, {"CTX_STATE of ", context_name(base)});
    if (value !== expected)
      fail($sformatf("readback: CTX_STATE of %s gave 0x%08h, expected 0x%08h", context_name(base), value, expected));
    timed_read(REG_CTX_DATA, value, {"CTX_DATA of ", where(base | (32'(15) << 12))});
    if (value !== expected)
      fail($sformatf("readback: field 15 of %s gave 0x%08h, expected 0x%08h", context_name(base), value, expected));
  endtask

  task automatic ctx_ready(logic [31:0] address);
    logic [31:0] value;
    longint start = sys.cycle;
    host.write_check(REG_CTX_ADDR, address);
    forever begin
      host.read_value(REG_CTX_STATE, value);
      if (int'(value[1:0]) == CTX_READY) begin
        if (llr_repeats > 0) reread_llr(address);
        return;
      end
      if (sys.cycle - start > poll_timeout) begin
        fail($sformatf("readback: %s not READY after %0d cycles, state %0d", context_name(address), poll_timeout,
                       value[1:0]));
        return;
      end
    end
  endtask

  // WATCH
  // Polls a context through the states it must pass: BUSY and READY of the old owner, FREE, then BUSY and READY
  // of the new owner. Polls may skip a state but never go back, and the watch must see the new owner BUSY (or
  // the context FREE when there is no new owner). Every poll that finds it BUSY reads one word of every field.
  // The values are what the store holds and are not checked, but each read must answer OKAY within the fetch
  // limit, field 15 must give the state and owner, and the words of the reference context must read as before.
  task automatic ctx_watch(logic [31:0] address, logic [31:0] from_tag, logic [31:0] to_tag);
    int step_state[$];
    logic [31:0] step_tag[$];
    int required;
    int position = -1;
    bit seen_required = 0;
    int busy_polls = 0;
    logic [31:0] value;
    longint start = sys.cycle;
    logic [31:0] base = address & 32'h0000_03FF;

    if (from_tag != NoTag) begin
      step_state = '{CTX_BUSY, CTX_READY};
      step_tag = '{from_tag, from_tag};
    end
    step_state.push_back(CTX_FREE);
    step_tag.push_back(from_tag != NoTag ? from_tag : NeverOwned);
    required = step_state.size() - 1;
    if (to_tag != NoTag) begin
      step_state.push_back(CTX_BUSY);
      step_tag.push_back(to_tag);
      required = step_state.size() - 1;
      step_state.push_back(CTX_READY);
      step_tag.push_back(to_tag);
    end
    foreach (step_tag[i]) if (!owner_known(step_tag[i])) return;

    while (position < step_state.size() - 1) begin
      int found = -1;
      host.write_check(REG_CTX_ADDR, base | (32'(15) << 12));
      timed_read(REG_CTX_STATE, value, {"CTX_STATE of ", context_name(base)});
      for (int i = (position < 0 ? 0 : position); i < step_state.size(); i++)
        if (int'(value[1:0]) == step_state[i] && int'(value[24:16]) == owner_slot(step_tag[i])) begin
          found = i;
          break;
        end
      if (found < 0) begin
        fail($sformatf("readback: %s read state %0d owner %0d at cycle %0d, out of order in the watch",
                       context_name(base), value[1:0], value[24:16], host.last_r_cycle));
        return;
      end
      if (found != position)
        note($sformatf("readback: %s state %0d owner %0d from cycle %0d", context_name(base), value[1:0], value[24:16],
                       host.last_ar_cycle));
      position = found;
      if (position == required) seen_required = 1;
      if (to_tag != NoTag && position == required) begin
        busy_polls++;
        busy_reads(base, slot[int'(to_tag)]);
      end
      if (sys.cycle - start > poll_timeout) begin
        fail($sformatf("readback: %s watch still at step %0d after %0d cycles", context_name(base), position,
                       poll_timeout));
        return;
      end
    end
    if (!seen_required)
      fail($sformatf("readback: the watch of %s never saw state %0d", context_name(base), step_state[required]));
    else if (to_tag != NoTag)
      note($sformatf("readback: %s read while BUSY on %0d polls", context_name(base), busy_polls));
  endtask

  task automatic busy_reads(logic [31:0] base, int owner);
    logic [31:0] value;
    int fields[6] = '{0, 1, 2, 3, 4, 5};
    int words[6] = '{17, 31, 1, 16, 5, 0};
    foreach (fields[i]) begin
      logic [31:0] address = base | (32'(fields[i]) << 12) | (32'(words[i]) << 16);
      host.write_check(REG_CTX_ADDR, address);
      timed_read(REG_CTX_DATA, value, {"CTX_DATA of the BUSY context, ", where(address)});
      unchecked_reads++;
    end
    host.write_check(REG_CTX_ADDR, base | (32'(15) << 12));
    timed_read(REG_CTX_DATA, value, {"field 15 of the BUSY context ", context_name(base)});
    if (!(int'(value[1:0]) inside {CTX_BUSY, CTX_READY}) || int'(value[24:16]) != owner
        || (value & 32'hFE00_FFFC) != 0)
      fail($sformatf("readback: field 15 of %s gave 0x%08h while BUSY, expected state 1 or 2 and owner %0d",
                     context_name(base), value, owner));
    foreach (reference[i]) begin
      logic [31:0] address = reference[i];
      host.write_check(REG_CTX_ADDR, address);
      timed_read(REG_CTX_DATA, value, {"CTX_DATA of the reference context, ", where(address)});
      if ((value & expected_mask[address]) !== (expected_value[address] & expected_mask[address]))
        fail($sformatf("readback: %s gave 0x%08h while %s was BUSY, it read 0x%08h before", where(address), value,
                       context_name(base), expected_value[address]));
    end
  endtask

  // Up to eight remembered words of one context, spread over its fields.
  function automatic void set_reference(logic [31:0] address);
    logic [31:0] words[$];
    reference.delete();
    foreach (expected_value[key]) if (key[9:0] == address[9:0]) words.push_back(key);
    if (words.size() == 0) begin
      fail($sformatf("readback: the reference %s was never read", context_name(address)));
      return;
    end
    for (int i = 0; i < 8 && i < words.size(); i++) reference.push_back(words[i * words.size() / 8]);
  endfunction

  // CTX_ADDR WRITE AGAINST A CTX_DATA READ
  // The fetch takes CTX_ADDR as it stands at the AR handshake, and a write has taken effect once its response is
  // valid. Each pair runs with the write ahead by three, two and one cycles, together, and behind by a cycle, so
  // both outcomes are reached on either side of the response.
  task automatic ctx_race(logic [31:0] old_address, logic [31:0] new_address);
    if (!expected_value.exists(old_address) || !expected_value.exists(new_address)) begin
      fail($sformatf("readback: race between %s and %s, which were never read", where(old_address),
                     where(new_address)));
      return;
    end
    for (int offset = -3; offset <= 1; offset++) begin
      logic [31:0] data;
      logic [31:0] want;
      logic [1:0] write_response;
      bit applies;
      host.write_check(REG_CTX_ADDR, old_address);
      repeat (2) @(posedge sys.clk);
      fork
        host.write(REG_CTX_ADDR, new_address, 4'hF, write_response, offset > 0 ? offset : 0, offset > 0 ? offset : 0);
        timed_read(REG_CTX_DATA, data, {"CTX_DATA raced by a CTX_ADDR write, ", where(new_address)},
                   offset < 0 ? -offset : 0);
      join
      applies = host.last_response_cycle >= 0 && host.last_response_cycle <= host.last_ar_cycle;
      want = applies ? expected_value[new_address] : expected_value[old_address];
      races++;
      if (host.last_write_accept_cycle == host.last_ar_cycle) races_same_cycle++;
      if (write_response !== RESP_OKAY) fail($sformatf("readback: raced CTX_ADDR write answered %b", write_response));
      if (data !== want)
        fail($sformatf({"readback: CTX_DATA read at cycle %0d with a CTX_ADDR write accepted at cycle %0d gave ",
                        "0x%08h, expected 0x%08h of %s"}, host.last_ar_cycle, host.last_write_accept_cycle, data,
                       want, where(applies ? new_address : old_address)));
    end
  endtask

  // STREAM HOLDS
  // The source presents nothing new once the beats of the phase reach the target. The check is made at the
  // falling edge, ahead of the rising edge where the source picks its next beat, as the matrix pacing does.
  function automatic string stream_name(int index);
    return index == 2 ? "s_apr" : index == 0 ? ch.name : re.name;
  endfunction

  function automatic longint taken(int index);
    return index == 2 ? apr.beats_taken : index == 0 ? ch.beats_taken : re.beats_taken;
  endfunction

  function automatic bit presenting(int index);
    return index == 2 ? apr.holding : index == 0 ? ch.holding : re.holding;
  endfunction

  function automatic void stall(int index, bit value);
    if (index == 2) apr.stalled = value;
    else if (index == 0) ch.stalled = value;
    else re.stalled = value;
  endfunction

  function automatic bit started(int index);
    return index == 2 ? apr.beats_taken != apr.phase_base : index == 0 ? ch.first_cycle >= 0 : re.first_cycle >= 0;
  endfunction

  // The source has stopped at its target with no beat presented.
  function automatic bit hold_reached(int index);
    return hold_active[index] && hold_phase[index] == phase && !presenting(index)
        && taken(index) - hold_base[index] == hold_target[index];
  endfunction

  task automatic hold(int index, longint target);
    if (hold_phase[index] != phase) begin
      if (started(index)) begin
        fail($sformatf("readback: %s took beats of phase %0d before its hold was set", stream_name(index), phase));
        return;
      end
      hold_phase[index] = phase;
      hold_base[index] = taken(index);
    end
    hold_target[index] = target;
    stall(index, 0);
    if (hold_active[index]) return;
    hold_active[index] = 1;
    fork
      watch_hold(index);
    join_none
  endtask

  task automatic watch_hold(int index);
    while (hold_active[index]) begin
      @(negedge sys.clk);
      if (!hold_active[index]) break;
      if (taken(index) - hold_base[index] + longint'(presenting(index)) >= hold_target[index]) stall(index, 1);
    end
  endtask

  task automatic release_hold(int index);
    longint count = taken(index) - hold_base[index];
    if (!hold_active[index]) begin
      fail($sformatf("readback: %s released without a hold", stream_name(index)));
      return;
    end
    if (count != hold_target[index] || presenting(index))
      fail($sformatf("readback: %s held at %0d beats of the phase with a beat presented %0b, expected %0d",
                     stream_name(index), count, presenting(index), hold_target[index]));
    hold_active[index] = 0;
    stall(index, 0);
  endtask

  // REACH
  // Reads whose AR handshake fell between the first and the latest m_llr beat of the phase met detection.
  function automatic void reach(int least);
    int during = 0;
    foreach (read_cycles[i])
      if (scoreboard.first_cycle >= 0 && read_cycles[i] >= scoreboard.first_cycle
          && read_cycles[i] <= scoreboard.last_cycle)
        during++;
    $display("FIGURE readback_reads_during_detection=%0d", during);
    if (llr_repeats > 0) begin
      int rereads = 0;
      foreach (llr_reread_cycles[i])
        if (scoreboard.first_cycle >= 0 && llr_reread_cycles[i] >= scoreboard.first_cycle
            && llr_reread_cycles[i] <= scoreboard.last_cycle)
          rereads++;
      $display("FIGURE readback_llr_rereads=%0d during_detection=%0d", llr_reread_cycles.size(), rereads);
      if (rereads < llr_repeats)
        fail($sformatf("readback: %0d LLR re-reads met detection, at least %0d must", rereads, llr_repeats));
    end
    if (during < least)
      fail($sformatf("readback: %0d reads met detection, the case asks for %0d", during, least));
  endfunction

  function automatic void report();
    if (reads == 0) return;
    $display("FIGURE readback_reads=%0d", reads);
    $display("FIGURE readback_unchecked_reads=%0d", unchecked_reads);
    $display("FIGURE readback_latency_max_cycles=%0d", latency_max);
    $display("FIGURE readback_latency_mean_cycles=%.2f", real'(latency_sum) / real'(reads));
    if (races > 0) $display("FIGURE readback_races=%0d same_cycle=%0d", races, races_same_cycle);
    if (check_conditions) $display("FIGURE readback_contexts_conditioned=%0d", contexts_conditioned);
    if (contexts_transformed > 0) $display("FIGURE readback_contexts_transformed=%0d", contexts_transformed);
    foreach (latency_histogram[cycles])
      note($sformatf("readback: %0d reads took %0d cycles", latency_histogram[cycles], cycles));
  endfunction
endclass
