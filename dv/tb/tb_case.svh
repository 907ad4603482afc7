typedef struct {
  string       op;
  logic [31:0] arg0;
  logic [31:0] arg1;
  logic [31:0] arg2;
} host_cmd_t;

typedef struct {
  int          phase;
  logic [31:0] prb;
  logic [31:0] cfg;
  logic [7:0]  tag;
  bit          sampled;
} push_t;

class tb_case;
  string dir;
  host_cmd_t commands[$];
  push_t pushes[$];
  stream_beat_t ch_beats[$];
  stream_beat_t re_beats[$];
  llr_beat_t llr_beats[$];
  int ready_percent = 100;
  int sink_seed;
  string measure = "none";
  int overlaps;  // pairs of jobs with different layer counts that must meet in the block
  bit steady;  // s_re must take one RE every RE_INTERVAL cycles after the first
  int first_reset_cycles;  // 0 keeps the power-up reset of every test
  bit first_early;  // the first phase presents its beats through the power-up reset
  bit sweep;  // the cuts by cycle count must meet an open m_llr job and a partly taken matrix
  bit ch_gaps_given;
  bit re_gaps_given;

  function new(string dir);
    this.dir = dir;
  endfunction

  function automatic int open_file(string name, bit required = 1);
    int fd = $fopen({dir, "/", name}, "r");
    if (fd == 0 && required) fail($sformatf("case file %s/%s cannot be opened", dir, name));
    return fd;
  endfunction

  static function automatic bit skip_line(string line);
    if (line.len() == 0) return 1;
    return line[0] == "#" || line[0] == "\n";
  endfunction

  function automatic bit load();
    if (!load_host()) return 0;
    if (!load_stream("s_ch.txt", 0, ch_beats, ch_gaps_given)) return 0;
    if (!load_stream("s_re.txt", 1, re_beats, re_gaps_given)) return 0;
    if (!load_llr()) return 0;
    load_settings("sink.txt");
    load_settings("settings.txt");
    note($sformatf("case %s: %0d host commands, %0d pushes, %0d s_ch, %0d s_re and %0d m_llr beats, measure %s",
                   dir, commands.size(), pushes.size(), ch_beats.size(), re_beats.size(), llr_beats.size(),
                   measure));
    return commands.size() > 0;
  endfunction

  // HOST SCRIPT
  // The shadows are followed here so that every push is known with its PRBs, layers and tag.
  function automatic bit load_host();
    int fd = open_file("host.txt");
    string line;
    logic [31:0] shadow_prb = '0;
    logic [31:0] shadow_cfg = '0;
    logic [31:0] shadow_tag = '0;
    int phase = 0;
    bit early = 0;
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      host_cmd_t command;
      string op;
      int count;
      if (skip_line(line)) continue;
      command.arg0 = '0;
      command.arg1 = '0;
      command.arg2 = '0;
      count = $sscanf(line, "%s", op);
      command.op = op;
      case (op)
        "W": count = $sscanf(line, "%s %h %h", op, command.arg0, command.arg1) - 1;
        "R": count = $sscanf(line, "%s %h %h %h", op, command.arg0, command.arg1, command.arg2) - 1;
        "PHASE", "WAIT_BEATS", "HARD_RESET", "STALL": count = $sscanf(line, "%s %d", op, command.arg0) - 1;
        "WAIT_CYCLES": count = $sscanf(line, "%s %d %d", op, command.arg0, command.arg1) - 1;
        "WAIT_BUSY": count = $sscanf(line, "%s %d %d %d", op, command.arg0, command.arg1, command.arg2) - 1;
        "WAIT_DONE", "SOFT_RESET", "EARLY": count = 0;
        // CONTEXT READBACK
        "SLOT", "HOLD_CH", "HOLD_RE", "HOLD_APR", "READBACK_REACH", "WAIT_JOB":
        count = $sscanf(line, "%s %d", op, command.arg0) - 1;
        "RELEASE_CH", "RELEASE_RE", "RELEASE_APR", "HOLD_LLR", "RELEASE_LLR": count = 0;
        "STATUS_WAIT":
        count = $sscanf(line, "%s %d %d %d", op, command.arg0, command.arg1, command.arg2) - 1;
        "CTX_READY", "CTX_REFERENCE": count = $sscanf(line, "%s %h", op, command.arg0) - 1;
        "CTX_RACE": count = $sscanf(line, "%s %h %h", op, command.arg0, command.arg1) - 1;
        "CTX", "CTX_STATE", "CTX_WATCH":
        count = $sscanf(line, "%s %h %h %h", op, command.arg0, command.arg1, command.arg2) - 1;
        default: count = -1;
      endcase
      if (count < 0 || (op == "W" && count != 2) || (op == "R" && count != 3) || (op == "WAIT_BUSY" && count != 3)
          || ((op == "PHASE" || op == "WAIT_BEATS" || op == "HARD_RESET" || op == "STALL") && count != 1)
          || (op == "WAIT_CYCLES" && count != 2)
          || (readback_arguments(op) >= 0 && count != readback_arguments(op))) begin
        fail($sformatf("host.txt: bad line '%s'", line));
        continue;
      end
      commands.push_back(command);
      if (op == "W") begin
        case (command.arg0[11:0])
          REG_JOB_PRB: shadow_prb = command.arg1;
          REG_JOB_CFG: shadow_cfg = command.arg1;
          REG_JOB_TAG: shadow_tag = command.arg1;
          REG_JOB_PUSH: pushes.push_back('{phase: phase, prb: shadow_prb, cfg: shadow_cfg, tag: shadow_tag[7:0], sampled: 0});
          default: ;
        endcase
      end
      if (op == "PHASE") phase = int'(command.arg0) + 1;

      // A hard reset clears the shadows, and an early one carries the testbench's JOB_TAG write.
      if (op == "EARLY") early = 1;
      if (op == "SOFT_RESET") early = 0;
      if (op == "HARD_RESET") begin
        shadow_prb = '0;
        shadow_cfg = '0;
        shadow_tag = early ? EARLY_RESET_TAG : '0;
        early = 0;
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  static function automatic int readback_arguments(string op);
    case (op)
      "SLOT", "HOLD_CH", "HOLD_RE", "HOLD_APR", "READBACK_REACH", "CTX_READY", "CTX_REFERENCE", "WAIT_JOB":
      return 1;
      "RELEASE_CH", "RELEASE_RE", "RELEASE_APR", "HOLD_LLR", "RELEASE_LLR": return 0;
      "CTX_RACE": return 2;
      "CTX", "CTX_STATE", "CTX_WATCH", "STATUS_WAIT": return 3;
      default: return -1;
    endcase
  endfunction

  function automatic void load_settings(string name);
    int fd = open_file(name, 0);
    string line;
    string key;
    string value;
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      if (skip_line(line) || $sscanf(line, "%s %s", key, value) != 2) continue;
      case (key)
        "ready_percent": ready_percent = value.atoi();
        "seed": sink_seed = value.atoi();
        "measure": measure = value;
        "overlaps": overlaps = value.atoi();
        "steady": steady = (value.atoi() != 0);
        "first_reset_cycles": first_reset_cycles = value.atoi();
        "first_early": first_early = (value.atoi() != 0);
        "sweep": sweep = (value.atoi() != 0);
        default: ;
      endcase
    end
    $fclose(fd);
  endfunction

  // STREAMS
  // On s_re every second beat of a job ends an RE, which is how latency pairs inputs with outputs.
  function automatic bit load_stream(string name, bit re_stream, ref stream_beat_t beats[$], output bit gaps_given);
    int fd = open_file(name);
    string line;
    int beat_in_job = 0;
    gaps_given = 0;
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      stream_beat_t beat;
      int last;
      if (skip_line(line)) continue;
      if ($sscanf(line, "%d %d %d %h", beat.phase, beat.gap, last, beat.data) != 4) begin
        fail($sformatf("%s: bad line '%s'", name, line));
        continue;
      end
      beat.last = (last != 0);
      beat.re_end = re_stream ? (beat_in_job % 2 == 1) : beat.last;
      beat_in_job = beat.last ? 0 : beat_in_job + 1;
      if (beat.gap != 0) gaps_given = 1;
      beats.push_back(beat);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic int bytes_of_tag(int phase, logic [7:0] tag);
    for (int i = pushes.size() - 1; i >= 0; i--)
      if (pushes[i].phase == phase && pushes[i].tag == tag) return job_bytes(pushes[i].cfg);
    return 0;
  endfunction

  // EXPECTED BEATS
  function automatic bit load_llr();
    int fd = open_file("m_llr.txt");
    string line;
    int job = 0;
    int re = 0;
    int beat_in_re = 0;
    int phase = -1;
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      llr_beat_t beat;
      string kind;
      int last;
      int bytes;
      if (skip_line(line)) continue;
      if ($sscanf(line, "%d %s %h %h %d %h", beat.phase, kind, beat.data, beat.keep, last, beat.user) != 6
          || !(kind == "E" || kind == "C")) begin
        fail($sformatf("m_llr.txt: bad line '%s'", line));
        continue;
      end
      if (beat.phase != phase) begin
        phase = beat.phase;
        job = 0;
        re = 0;
        beat_in_re = 0;
      end
      beat.certain = (kind == "E");
      beat.last = (last != 0);
      bytes = bytes_of_tag(beat.phase, beat.user[7:0]);
      if (bytes == 0) fail($sformatf("m_llr.txt: tag 0x%02h of phase %0d was never pushed", beat.user[7:0], phase));
      beat.job = job;
      beat.re = re;
      beat.beat = beat_in_re;
      beat.re_end = beat.last || bytes <= 32 || beat_in_re == 1;
      if (beat.re_end) begin
        re++;
        beat_in_re = 0;
      end else beat_in_re++;
      if (beat.last) begin
        job++;
        re = 0;
      end
      llr_beats.push_back(beat);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic void beats_of_phase(int phase, bit re_stream, ref stream_beat_t out[$]);
    if (re_stream) begin
      foreach (re_beats[i]) if (re_beats[i].phase == phase) out.push_back(re_beats[i]);
    end else begin
      foreach (ch_beats[i]) if (ch_beats[i].phase == phase) out.push_back(ch_beats[i]);
    end
  endfunction

  function automatic void llr_of_phase(int phase, ref llr_beat_t out[$]);
    foreach (llr_beats[i]) if (llr_beats[i].phase == phase) out.push_back(llr_beats[i]);
  endfunction
endclass
