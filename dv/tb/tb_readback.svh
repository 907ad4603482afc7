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
    expected_value[address] = expected;
    expected_mask[address] = mask;
    if ((data & mask) !== (expected & mask))
      fail($sformatf("readback: CTX_DATA of %s gave 0x%08h, expected 0x%08h under mask 0x%08h", where(address), data,
                     expected, mask));
  endtask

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
    foreach (latency_histogram[cycles])
      note($sformatf("readback: %0d reads took %0d cycles", latency_histogram[cycles], cycles));
  endfunction
endclass
