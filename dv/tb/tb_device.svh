typedef class tb_model;

class tb_device;
  // SETTINGS
  int unsigned block_bytes = 4096;
  int unsigned din_segment = 32768;
  int unsigned grant_sizes[$];
  int unsigned dout_segment = 8192;          // engine's effective DOUT_SEG
  int unsigned grant_limit = 4;              // engine's effective GRANT_LIMIT
  int unsigned segment_value[$];             // DOUT_SEG rewritten under traffic, each value
  longint unsigned segment_from[$];          // and the cycles its write was accepted
  longint unsigned segment_done[$];          // and answered
  int unsigned segment_checks;
  int unsigned tag_limit = 256;              // engine's effective TAG_LIMIT
  int unsigned first_delay_min = 20;
  int unsigned first_delay_max = 200;
  int unsigned packet_gap_max = 20;
  bit silent;                                // takes commands and never answers them
  tm_policy_e tm_policy[8];                  // per slot, used when tm_plans is empty
  tm_policy_e tm_plans[$];                   // one per request, oldest first
  int unsigned tm_delay = 10;                // cycles before an automatic answer
  bit held_luns[int];                        // tasks of these LUNs send nothing
  tb_cmd tm_named[8];                        // command named by a slot's Abort Task or Query Task, when the test tracks it

  tb_upiu out_q[$];
  tb_dev_task live[int];
  tb_dev_task answered[int];                 // answered tags, whose old grants may still arrive
  tb_cmd nop_waiting[$];                     // NOP OUT carries no serial, so they are matched in order
  longint unsigned pushed;
  longint unsigned delivered;
  longint unsigned cut;                      // packets a link reset ended before their last beat
  tb_cmd plans[int];
  local bit [7:0] storage[longint unsigned];
  tb_rng rng;
  longint unsigned now;
  tb_model model;

  // TASK MANAGEMENT
  tb_dev_tm tm_requests[$];                  // in arrival order
  local tb_dev_tm tm_waiting[$];             // automatic answers not yet pushed
  local int tm_last_seq[8];

  // STATISTICS
  int unsigned commands_seen;
  int unsigned most_live;
  int unsigned data_out_packets;
  int unsigned data_in_packets;
  int unsigned rtt_packets;
  int unsigned data_out_after_answer;
  int unsigned tasks_aborted;
  int unsigned commands_dropped;
  int unsigned most_grants_tag;              // open grants of one tag
  int unsigned most_grants;                  // open grants across live tags
  int unsigned packets_cut;                  // host packets ended short and dropped
  bit cuts_expected;                         // set by a test that resets one block alone

  function new(tb_rng rng);
    this.rng = rng;
    grant_sizes = '{24576, 32768, 8192};
    foreach (tm_policy[s]) tm_policy[s] = TmAnswerComplete;
    foreach (tm_last_seq[s]) tm_last_seq[s] = -1;
  endfunction

  function void reset();
    out_q.delete();
    live.delete();
    answered.delete();
    nop_waiting.delete();
    tm_requests.delete();
    tm_waiting.delete();
    foreach (tm_last_seq[s]) tm_last_seq[s] = -1;
    pushed = 0;
    delivered = 0;
    cut = 0;
  endfunction

  function void register(tb_cmd cmd);
    plans[cmd.serial] = cmd;
    if (cmd.desc.kind == 2'd2 && !cmd.not_sent) nop_waiting.push_back(cmd);
  endfunction

  function void push(tb_upiu upiu);
    out_q.push_back(upiu);
    pushed++;
  endfunction

  function tb_dev_task find(tb_cmd cmd);
    foreach (live[tag]) if (live[tag].cmd == cmd) return live[tag];
    return null;
  endfunction

  function tb_dev_task task_of(int tag);
    if (live.exists(tag)) return live[tag];
    if (answered.exists(tag)) return answered[tag];
    return null;
  endfunction

  // HOLDING TASKS
  function void release_lun(bit [7:0] lun);
    held_luns.delete(int'(lun));
    foreach (live[tag]) if (live[tag].lun == lun) live[tag].held = 1'b0;
  endfunction

  // After the engine declares the device lost, every tag it held is free
  // again, so the tasks are dropped without an answer.
  function void forget_tasks();
    foreach (live[tag]) answered[tag] = live[tag];
    live.delete();
  endfunction

  // True when the bytes at address - 1 and address lie in one scatter entry
  // of a command the device holds, both inside its transfer
  function bit inside_transfer(longint unsigned address);
    foreach (live[tag]) if (entry_spans(live[tag].cmd, address)) return 1'b1;
    foreach (answered[tag]) if (entry_spans(answered[tag].cmd, address)) return 1'b1;
    return 1'b0;
  endfunction

  local static function bit entry_spans(tb_cmd cmd, longint unsigned address);
    longint unsigned position = 0;
    foreach (cmd.entries[e]) begin
      longint unsigned low = cmd.entries[e].address;
      longint unsigned high = low + 64'(cmd.entries[e].length);
      if (address > low && address < high) return position + (address - low) < 64'(cmd.desc.expected_length);
      position += 64'(cmd.entries[e].length);
    end
    return 1'b0;
  endfunction

  // STORAGE
  static function bit [7:0] initial_byte(bit [7:0] lun, longint unsigned address);
    bit [63:0] hash = ({lun, address[55:0]} + 64'h1234_5678) * 64'hC2B2_AE3D_27D4_EB4F;
    return hash[60:53];
  endfunction

  function bit [7:0] read_storage(bit [7:0] lun, longint unsigned address);
    longint unsigned key = {lun, address[55:0]};
    if (storage.exists(key)) return storage[key];
    return initial_byte(lun, address);
  endfunction

  function void write_storage(bit [7:0] lun, longint unsigned address, bit [7:0] value);
    storage[{lun, address[55:0]}] = value;
  endfunction

  // FROM THE HOST
  // A packet that ends before its header's length, or with the link's cut
  // beat, was cut by a reset and is dropped.
  function void host_packet_cut(tb_upiu upiu, string why);
    packets_cut++;
    if (cuts_expected) tb_log::note($sformatf("device: dropped a packet of %0d bytes, %s: %s", upiu.bytes.size(), why, upiu.describe()));
    else tb_log::error($sformatf("link tx: packet of %0d bytes, %s: %s", upiu.bytes.size(), why, upiu.describe()));
  endfunction

  function void host_packet(tb_upiu upiu);
    case (upiu.kind())
      TypeCommand: accept_command(upiu);
      TypeDataOut: accept_data_out(upiu);
      TypeNopOut: accept_nop_out(upiu);
      TypeQueryRequest: accept_query(upiu);
      TypeTmRequest: accept_tm_request(upiu);
      default: tb_log::error($sformatf("device: unexpected UPIU from host: %s", upiu.describe()));
    endcase
  endfunction

  local function void accept_command(tb_upiu upiu);
    tb_cmd cmd;
    tb_dev_task task_state;
    int serial;
    bit [7:0] expected_flags;

    serial = int'(upiu.get32(HeaderBytes - 4));
    if (!plans.exists(serial)) begin
      tb_log::error($sformatf("device: Command with unknown CDB serial %0d: %s", serial, upiu.describe()));
      return;
    end
    cmd = plans[serial];
    cmd.times_sent++;
    commands_seen++;
    tb_log::check(cmd.times_sent == 1, $sformatf("device: %s sent %0d times", cmd.describe(), cmd.times_sent));
    tb_log::check(!cmd.not_sent, $sformatf("device: %s should have failed the descriptor checks", cmd.describe()));
    tb_log::check(!cmd.dropped, $sformatf("device: %s arrived after an Abort Task that found it unsent", cmd.describe()));
    cmd.sent_at = $realtime;

    // Header fields
    expected_flags = cmd.desc.direction == DirRead ? 8'h01 : cmd.desc.direction == DirWrite ? 8'h02 : 8'h00;
    tb_log::check(upiu.bytes.size() == HeaderBytes, $sformatf("device: Command is %0d bytes", upiu.bytes.size()));
    tb_log::check(upiu.flags() == expected_flags, $sformatf("device: Command flags 0x%02x, expected 0x%02x for %s", upiu.flags(), expected_flags, cmd.describe()));
    tb_log::check(upiu.lun() == cmd.desc.lun, $sformatf("device: Command LUN 0x%02x for %s", upiu.lun(), cmd.describe()));
    tb_log::check(upiu.segment_length() == 0, $sformatf("device: Command data segment length %0d", upiu.segment_length()));
    tb_log::check(upiu.word1() == cmd.desc.expected_length, $sformatf("device: Command expected length %0d for %s", upiu.word1(), cmd.describe()));
    tb_log::check(upiu.zero_bytes(4, 7), $sformatf("device: Command unused bytes 4 to 7 not zero: %s", upiu.describe()));
    for (int i = 0; i < 16; i++)
      tb_log::check(upiu.get8(16 + i) == cmd.desc.opaque[i], $sformatf("device: CDB byte %0d is 0x%02x, expected 0x%02x", i, upiu.get8(16 + i), cmd.desc.opaque[i]));

    // Tag rules
    if (live.exists(int'(upiu.tag()))) begin
      tb_log::error($sformatf("device: tag %0d reused while live, %s", upiu.tag(), cmd.describe()));
      return;
    end
    tb_log::check(live.num() < tag_limit, $sformatf("device: %0d tags live with a limit of %0d", live.num() + 1, tag_limit));

    if (answered.exists(int'(upiu.tag()))) answered.delete(int'(upiu.tag()));
    task_state = new();
    task_state.cmd = cmd;
    task_state.tag = upiu.tag();
    task_state.lun = upiu.lun();
    task_state.direction = cmd.desc.direction;
    task_state.ready_cycle = now + longint'(rng.range(first_delay_min, first_delay_max));
    task_state.held = held_luns.exists(int'(task_state.lun));
    plan_answer(task_state);
    live[int'(task_state.tag)] = task_state;
    if (live.num() > most_live) most_live = live.num();
    tb_log::note($sformatf("device: tag %0d %s", task_state.tag, cmd.describe()));
  endfunction

  local function void accept_nop_out(tb_upiu upiu);
    tb_cmd cmd;
    tb_dev_task task_state;
    if (nop_waiting.size() == 0) begin
      tb_log::error($sformatf("device: NOP OUT with none posted: %s", upiu.describe()));
      return;
    end
    cmd = nop_waiting.pop_front();
    cmd.times_sent++;
    commands_seen++;
    tb_log::check(upiu.bytes.size() == HeaderBytes, $sformatf("device: NOP OUT is %0d bytes", upiu.bytes.size()));
    tb_log::check(upiu.lun() == cmd.desc.lun, $sformatf("device: NOP OUT LUN 0x%02x for %s", upiu.lun(), cmd.describe()));
    tb_log::check(upiu.flags() == 8'h00 && upiu.zero_bytes(4, 31), $sformatf("device: NOP OUT fields not zero: %s", upiu.describe()));
    if (live.exists(int'(upiu.tag()))) begin
      tb_log::error($sformatf("device: tag %0d reused while live by a NOP OUT", upiu.tag()));
      return;
    end
    if (answered.exists(int'(upiu.tag()))) answered.delete(int'(upiu.tag()));
    task_state = new();
    task_state.cmd = cmd;
    task_state.tag = upiu.tag();
    task_state.lun = upiu.lun();
    task_state.direction = DirNone;
    task_state.ready_cycle = now + longint'(rng.range(first_delay_min, first_delay_max));
    task_state.answer = tb_upiu::make(TypeNopIn, 8'h00, upiu.lun(), upiu.tag());
    cmd.expected_transfer = 0;
    live[int'(task_state.tag)] = task_state;
    if (live.num() > most_live) most_live = live.num();
  endfunction

  local function void accept_query(tb_upiu upiu);
    tb_cmd cmd;
    tb_dev_task task_state;
    bit [7:0] expected_flags;
    int unsigned expected_data;
    bit [7:0] payload[$];
    int serial = int'(upiu.get32(HeaderBytes - 4));
    if (!plans.exists(serial)) begin
      tb_log::error($sformatf("device: Query Request with unknown serial %0d: %s", serial, upiu.describe()));
      return;
    end
    cmd = plans[serial];
    cmd.times_sent++;
    commands_seen++;
    tb_log::check(cmd.times_sent == 1, $sformatf("device: %s sent %0d times", cmd.describe(), cmd.times_sent));
    tb_log::check(!cmd.not_sent, $sformatf("device: %s should never have been sent", cmd.describe()));
    expected_flags = cmd.desc.direction == DirWrite ? 8'h02 : 8'h01;
    expected_data = cmd.desc.direction == DirWrite ? cmd.desc.expected_length : 0;
    tb_log::check(upiu.segment_length() == expected_data && upiu.data_bytes() == expected_data,
                  $sformatf("device: Query Request carries %0d bytes, expected %0d: %s", upiu.data_bytes(), expected_data, upiu.describe()));
    if (cmd.lenient_data) cmd.data_out_log.push_back(upiu);
    for (int i = 0; i < int'(expected_data) && i < int'(upiu.data_bytes()) && i < cmd.write_data.size() && !cmd.lenient_data; i++) begin
      if (upiu.data(i) != cmd.write_data[i]) begin
        tb_log::error($sformatf("device: Query write byte %0d is 0x%02x, expected 0x%02x", i, upiu.data(i), cmd.write_data[i]));
        break;
      end
    end
    cmd.data_out_bytes = upiu.data_bytes();
    tb_log::check(upiu.flags() == expected_flags && upiu.lun() == 8'h00 && upiu.zero_bytes(5, 7),
                  $sformatf("device: Query Request header: %s", upiu.describe()));
    tb_log::check(upiu.function_code() == cmd.desc.query_function,
                  $sformatf("device: Query function 0x%02x, expected 0x%02x", upiu.function_code(), cmd.desc.query_function));
    tb_log::check(upiu.word1() == cmd.desc.expected_length, $sformatf("device: Query expected length %0d", upiu.word1()));
    for (int i = 0; i < 16; i++)
      tb_log::check(upiu.get8(16 + i) == cmd.desc.opaque[i], $sformatf("device: Query byte %0d is 0x%02x, expected 0x%02x",
                                                                       16 + i, upiu.get8(16 + i), cmd.desc.opaque[i]));
    if (live.exists(int'(upiu.tag()))) begin
      tb_log::error($sformatf("device: tag %0d reused while live by a Query", upiu.tag()));
      return;
    end
    if (answered.exists(int'(upiu.tag()))) answered.delete(int'(upiu.tag()));
    task_state = new();
    task_state.cmd = cmd;
    task_state.tag = upiu.tag();
    task_state.lun = cmd.desc.lun;
    task_state.direction = DirNone;
    task_state.held = held_luns.exists(int'(task_state.lun));
    task_state.ready_cycle = now + longint'(rng.range(first_delay_min, first_delay_max));
    task_state.answer = tb_upiu::make(TypeQueryResponse, 8'h00, 8'h00, upiu.tag());
    task_state.answer.bytes[4] = cmd.desc.query_function;
    task_state.answer.bytes[16] = 8'(cmd.serial);
    // A Query read returns its data in the Query Response.
    if (cmd.desc.direction != DirWrite) begin
      for (int i = 0; i < 24; i++) payload.push_back(8'(cmd.serial + i * 13));
      task_state.answer.set_data(payload);
    end
    cmd.expected_transfer = cmd.desc.direction == DirWrite ? cmd.desc.expected_length : 0;
    live[int'(task_state.tag)] = task_state;
    if (live.num() > most_live) most_live = live.num();
  endfunction

  // TASK MANAGEMENT REQUESTS
  // A request is taken at its last beat, without waiting for room on the
  // receive stream, and a successful function is applied at once.
  local function void accept_tm_request(tb_upiu upiu);
    tb_dev_tm request = new();
    bit [7:0] function_code = upiu.function_code();
    bit targeted = function_code == TmFunctionAbortTask || function_code == TmFunctionQueryTask;

    request.request = upiu;
    request.slot = int'(upiu.tag()[2:0]);
    request.seq = int'(upiu.tag()[7:3]);
    request.function_code = function_code;
    request.lun = upiu.get8(16);
    request.target_tag = targeted ? upiu.get8(20) : 8'h00;
    request.arrival = now;
    if (tm_plans.size() > 0) request.policy = tm_plans.pop_front();
    else request.policy = tm_policy[request.slot];
    if (targeted && tm_named[request.slot] != null) request.target = tm_named[request.slot];
    else if (targeted && live.exists(int'(request.target_tag))) request.target = live[int'(request.target_tag)].cmd;
    else if (targeted && answered.exists(int'(request.target_tag))) request.target = answered[int'(request.target_tag)].cmd;
    if (targeted && tm_named[request.slot] != null && find(request.target) != null)
      tb_log::check(find(request.target).tag == request.target_tag,
                    $sformatf("device: %s names tag %0d, its target %s holds tag %0d", request.describe(), request.target_tag,
                              request.target.describe(), find(request.target).tag));

    tb_log::check(upiu.bytes.size() == HeaderBytes && upiu.segment_length() == 0,
                  $sformatf("device: Task Management Request of %0d bytes: %s", upiu.bytes.size(), upiu.describe()));
    tb_log::check(function_code inside {TmFunctionAbortTask, TmFunctionClearTaskSet, TmFunctionLuReset, TmFunctionTargetReset,
                                        TmFunctionQueryTask},
                  $sformatf("device: Task Management Request with function 0x%02x", function_code));
    tb_log::check(upiu.lun() == request.lun, $sformatf("device: Task Management Request LUN 0x%02x, parameter 1 0x%02x",
                                                       upiu.lun(), request.lun));
    tb_log::check(function_code != TmFunctionTargetReset || request.lun == 8'h00,
                  $sformatf("device: Target Reset names LUN 0x%02x", request.lun));
    tb_log::check(upiu.flags() == 8'h00 && upiu.zero_bytes(5, 15) && upiu.zero_bytes(17, 19) && upiu.zero_bytes(21, 31)
                  && (targeted || upiu.get8(20) == 8'h00),
                  $sformatf("device: Task Management Request unused fields not zero: %s", upiu.describe()));
    if (targeted && request.target != null)
      tb_log::check(request.target.desc.lun == request.lun,
                    $sformatf("device: %s names LUN 0x%02x, its target has LUN 0x%02x", request.describe(), request.lun,
                              request.target.desc.lun));
    check_sequence(request);

    tm_requests.push_back(request);
    tb_log::note($sformatf("device: %s, policy %s", request.describe(), request.policy.name()));
    if (request.policy inside {TmAnswerNever, TmAnswerManual}) return;
    settle_tm(request, request.policy);
    request.due = now + longint'(tm_delay);
    tm_waiting.push_back(request);
  endfunction

  // A slot takes its next sequence number that no unanswered request of the
  // slot still holds.
  local function void check_sequence(tb_dev_tm request);
    bit held[32];
    int expected;
    foreach (tm_requests[i])
      if (tm_requests[i].slot == request.slot && !tm_requests[i].delivered) held[tm_requests[i].seq] = 1'b1;
    tb_log::check(!held[request.seq], $sformatf("device: %s reuses the sequence number of an unanswered request", request.describe()));
    expected = next_sequence(request.slot);
    if (expected >= 0)
      tb_log::check(request.seq == expected, $sformatf("device: %s, expected sequence number %0d", request.describe(), expected));
    tm_last_seq[request.slot] = request.seq;
  endfunction

  // Negative while the slot has sent nothing since reset
  local function int next_sequence(int slot);
    bit held[32];
    int expected;
    if (tm_last_seq[slot] < 0) return -1;
    foreach (tm_requests[i])
      if (tm_requests[i].slot == slot && !tm_requests[i].delivered) held[tm_requests[i].seq] = 1'b1;
    expected = (tm_last_seq[slot] + 1) % 32;
    for (int i = 0; i < 32 && held[expected]; i++) expected = (expected + 1) % 32;
    return expected;
  endfunction

  // A request that ended in the engine without reaching the link still took
  // the slot's next sequence number.
  function void local_request(int slot);
    tm_last_seq[slot] = next_sequence(slot);
  endfunction

  // Settles the answer of a request. A successful abort or reset stops the
  // tasks it names at once, except those whose answer is already on its way.
  local function void settle_tm(tb_dev_tm request, tm_policy_e kind);
    bit [7:0] service;
    if (kind == TmAnswerReject) begin
      request.answer = tb_upiu::make(TypeReject, 8'h00, request.lun, request.request.tag());
      request.answer.set_response(8'h01);
      request.answer.bytes[16] = TypeTmRequest;
      return;
    end
    service = kind == TmAnswerFailed ? TmServiceFailed : kind == TmAnswerSucceeded ? TmServiceSucceeded : TmServiceComplete;
    if (request.function_code == TmFunctionQueryTask && kind != TmAnswerFailed)
      service = request.target != null && find(request.target) != null && !find(request.target).answer_queued
                ? TmServiceSucceeded : TmServiceComplete;
    if (service != TmServiceFailed) apply_tm(request);
    request.answer = tb_upiu::make(TypeTmResponse, 8'h00, request.lun, request.request.tag());
    request.answer.bytes[16] = service;
  endfunction

  function void answer_tm(tb_dev_tm request, tm_policy_e kind);
    if (request.answer != null) begin
      tb_log::error($sformatf("device: %s answered twice", request.describe()));
      return;
    end
    settle_tm(request, kind);
    push(request.answer);
  endfunction

  // An answer that arrives after the engine gave up on the request. The
  // device takes no action on its tasks.
  function void answer_tm_late(tb_dev_tm request, bit [7:0] service);
    request.answer = tb_upiu::make(TypeTmResponse, 8'h00, request.lun, request.request.tag());
    request.answer.bytes[16] = service;
    push(request.answer);
  endfunction

  local function void apply_tm(tb_dev_tm request);
    int victims[$];
    bit named = request.function_code == TmFunctionAbortTask && request.target != null && tm_named[request.slot] == request.target;

    // A named target that never arrived was dropped by the engine, which
    // sends no command after the request that found it aborting.
    if (named && request.target.times_sent == 0) begin
      request.target.dropped = 1'b1;
      commands_dropped++;
      if (model != null) model.expect_engine_answer(request.target, ResponseAborted);
      tb_log::note($sformatf("device: %s found its target unsent, %s", request.describe(), request.target.describe()));
    end

    foreach (live[tag]) begin
      tb_dev_task task_state = live[tag];
      bit scsi = task_state.cmd.desc.kind == KindScsi;
      if (task_state.answer_queued) continue;
      case (request.function_code)
        TmFunctionAbortTask:
          if (named ? task_state.cmd == request.target : tag == int'(request.target_tag) && task_state.lun == request.lun)
            victims.push_back(tag);
        // Queries and NOP OUTs stay, as no reset but Target Reset scopes them.
        TmFunctionClearTaskSet, TmFunctionLuReset: if (scsi && task_state.lun == request.lun) victims.push_back(tag);
        TmFunctionTargetReset: victims.push_back(tag);
        default: ;
      endcase
    end
    foreach (victims[i]) begin
      tb_dev_task task_state = live[victims[i]];
      answered[victims[i]] = task_state;
      live.delete(victims[i]);
      tasks_aborted++;
      if (model != null) model.device_aborted(task_state.cmd);
      tb_log::note($sformatf("device: tag %0d aborted by %s, %s", victims[i], request.describe(), task_state.cmd.describe()));
    end
  endfunction

  function tb_dev_tm last_tm(int slot);
    for (int i = tm_requests.size() - 1; i >= 0; i--) if (tm_requests[i].slot == slot) return tm_requests[i];
    return null;
  endfunction

  function int unsigned tm_count(int slot);
    int unsigned count = 0;
    foreach (tm_requests[i]) if (slot < 0 || tm_requests[i].slot == slot) count++;
    return count;
  endfunction

  // Decides how much data moves and builds the answer, following the
  // command's plan and the usual SCSI meaning of the CDB.
  local function void plan_answer(tb_dev_task task_state);
    tb_cmd cmd = task_state.cmd;
    int unsigned expected = cmd.desc.expected_length;
    int unsigned asked = 0;
    bit [7:0] status = ScsiGood;
    bit [7:0] sense_key = 8'h00;
    bit [7:0] sense_code = 8'h00;
    bit has_data = 1'b0;
    tb_upiu answer;
    bit [7:0] payload[$];
    bit [7:0] flags = 8'h00;
    int unsigned residual = 0;

    case (cmd.opcode())
      OpRead10, OpWrite10: begin
        asked = cmd.blocks() * block_bytes;
        has_data = 1'b1;
      end
      OpTestUnitReady, OpVerify10: asked = 0;
      default: begin
        status = ScsiCheckCondition;
        sense_key = SenseIllegalRequest;
        sense_code = 8'h20;
      end
    endcase

    if (task_state.lun[LunWlunBit] && cmd.opcode() != OpTestUnitReady) begin
      status = ScsiCheckCondition;
      sense_key = SenseIllegalRequest;
      sense_code = 8'h25;
      has_data = 1'b0;
    end

    task_state.transfer = has_data ? (asked < expected ? asked : expected) : 0;
    if (status == ScsiGood) begin
      case (cmd.plan)
        PlanCheck: begin
          status = ScsiCheckCondition;
          sense_key = SenseMediumError;
          sense_code = 8'h11;
          task_state.transfer = cmd.partial_bytes < task_state.transfer ? cmd.partial_bytes : task_state.transfer;
        end
        PlanBusy: begin
          status = ScsiBusy;
          task_state.transfer = 0;
        end
        default: ;
      endcase
    end
    cmd.expected_transfer = task_state.transfer;

    if (cmd.plan == PlanReject) begin
      task_state.transfer = 0;
      cmd.expected_transfer = 0;
      answer = tb_upiu::make(TypeReject, 8'h00, task_state.lun, task_state.tag);
      answer.set_response(8'h01);
      answer.bytes[16] = TypeCommand;
      task_state.answer = answer;
      return;
    end

    if (status == ScsiGood && has_data) begin
      if (asked < expected) begin
        flags = FlagUnderflow;
        residual = expected - asked;
      end else if (asked > expected) begin
        flags = FlagOverflow;
        residual = asked - expected;
      end
    end else if (status != ScsiGood && expected > task_state.transfer) begin
      flags = FlagUnderflow;
      residual = expected - task_state.transfer;
    end

    answer = tb_upiu::make(TypeResponse, flags, task_state.lun, task_state.tag);
    answer.set_response(8'h00);
    answer.set_status(status);
    answer.set_word1(residual);
    if (status == ScsiCheckCondition) begin
      // Sense length, then fixed-format sense data
      payload = '{8'h00, 8'd18, 8'h70, 8'h00, sense_key, 8'h00, 8'h00, 8'h00, 8'h00, 8'd10,
                  8'h00, 8'h00, 8'h00, 8'h00, sense_code, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      payload[4] = sense_key;
      payload[14] = sense_code;
      payload[15] = 8'(cmd.serial);
      answer.set_data(payload);
    end
    task_state.answer = answer;
  endfunction

  local function void accept_data_out(tb_upiu upiu);
    tb_dev_task task_state;
    tb_cmd cmd;
    int unsigned offset = upiu.word2();
    int unsigned length = upiu.segment_length();
    int unsigned grant_left;
    int unsigned expected_length;
    longint unsigned base;

    data_out_packets++;
    if (live.exists(int'(upiu.tag()))) begin
      task_state = live[int'(upiu.tag())];
    end else if (answered.exists(int'(upiu.tag()))) begin
      task_state = answered[int'(upiu.tag())];
      data_out_after_answer++;
    end else begin
      tb_log::error($sformatf("device: Data Out for tag %0d that is not live: %s", upiu.tag(), upiu.describe()));
      return;
    end
    cmd = task_state.cmd;
    if (task_state.direction != DirWrite) begin
      tb_log::error($sformatf("device: Data Out for a non-write tag %0d, %s", upiu.tag(), cmd.describe()));
      return;
    end
    tb_log::check(upiu.lun() == task_state.lun, $sformatf("device: Data Out LUN 0x%02x, RTT LUN 0x%02x", upiu.lun(), task_state.lun));
    tb_log::check(upiu.flags() == 8'h00 && upiu.zero_bytes(4, 7) && upiu.zero_bytes(12, 15) && upiu.zero_bytes(20, 31),
                  $sformatf("device: Data Out unused fields not zero: %s", upiu.describe()));
    tb_log::check(upiu.data_bytes() == length, $sformatf("device: Data Out carries %0d bytes, header says %0d", upiu.data_bytes(), length));
    if (task_state.grant_end.size() == 0) begin
      tb_log::error($sformatf("device: Data Out outside any grant, tag %0d offset %0d length %0d", upiu.tag(), offset, length));
      return;
    end
    if (offset != task_state.received) begin
      tb_log::error($sformatf("device: Data Out tag %0d at offset %0d, expected %0d", upiu.tag(), offset, task_state.received));
      return;
    end
    grant_left = task_state.grant_end[0] - offset;
    expected_length = grant_left < dout_segment ? grant_left : dout_segment;
    if (length == 0 || length > grant_left) begin
      tb_log::error($sformatf("device: Data Out tag %0d offset %0d length %0d outside the grant ending at %0d",
                              upiu.tag(), offset, length, task_state.grant_end[0]));
      return;
    end
    if (segment_value.size() > 0)
      tb_log::check(segment_fits(task_state, length, grant_left),
                    $sformatf("device: Data Out tag %0d offset %0d is %0d bytes with %0d left in the grant, which no DOUT_SEG since the RTT gives (%s)",
                              upiu.tag(), offset, length, grant_left, segments_since(task_state)));
    else
      tb_log::check(length == expected_length, $sformatf("device: Data Out tag %0d offset %0d is %0d bytes, expected %0d (segment %0d)",
                                                         upiu.tag(), offset, length, expected_length, dout_segment));

    base = longint'(cmd.lba()) * longint'(block_bytes);
    if (cmd.lenient_data) cmd.data_out_log.push_back(upiu);
    for (int i = 0; i < int'(length); i++) begin
      bit [7:0] value = upiu.data(i);
      int unsigned position = offset + i;
      if (!cmd.lenient_data && position < cmd.write_data.size() && value != cmd.write_data[position]) begin
        tb_log::error($sformatf("device: Data Out tag %0d byte %0d is 0x%02x, expected 0x%02x, %s",
                                upiu.tag(), position, value, cmd.write_data[position], cmd.describe()));
        break;
      end
      write_storage(task_state.lun, base + longint'(position), value);
    end
    task_state.received += length;
    cmd.data_out_bytes = task_state.received - task_state.lost;
    if (task_state.received == task_state.grant_end[0]) void'(task_state.grant_end.pop_front());
  endfunction

  // SEGMENTS UNDER DOUT_SEG REWRITES
  // A segment may follow any value in force from a few cycles before its
  // grant's RTT was made, because the write reaches the engine a little
  // after its response and the RTT a little after it was made.
  local function longint unsigned grant_start(tb_dev_task task_state);
    longint unsigned made;
    if (task_state.grant_end.size() == 0 || !task_state.grant_made.exists(task_state.grant_end[0])) return 0;
    made = task_state.grant_made[task_state.grant_end[0]];
    return made > 8 ? made - 8 : 0;
  endfunction

  local function bit segment_fits(tb_dev_task task_state, int unsigned length, int unsigned grant_left);
    longint unsigned start = grant_start(task_state);
    segment_checks++;
    for (int i = segment_value.size() - 1; i >= 0; i--) begin
      if ((grant_left < segment_value[i] ? grant_left : segment_value[i]) == length) return 1'b1;
      if (segment_done[i] < start) break;
    end
    return 1'b0;
  endfunction

  local function string segments_since(tb_dev_task task_state);
    longint unsigned start = grant_start(task_state);
    string text = "";
    for (int i = segment_value.size() - 1; i >= 0; i--) begin
      text = {$sformatf("%0d from cycle %0d", segment_value[i], segment_from[i]), text == "" ? "" : ", ", text};
      if (segment_done[i] < start) break;
    end
    return $sformatf("RTT made at cycle %0d, values %s", start + 8, text);
  endfunction

  // LINK RESETS
  // The engine counts a Data Out cut by a link reset as sent, so the device
  // takes the next segment of the grant where the cut one would have ended.
  function void data_out_cut(tb_upiu header);
    tb_dev_task task_state = task_of(int'(header.tag()));
    int unsigned length = header.segment_length();
    if (task_state == null || task_state.grant_end.size() == 0 || header.word2() != task_state.received) return;
    if (task_state.received + length > task_state.grant_end[0]) return;
    task_state.received += length;
    task_state.lost += length;
    if (task_state.received == task_state.grant_end[0]) void'(task_state.grant_end.pop_front());
  endfunction

  // A Data In that the engine dropped without moving its offset, which must
  // be the last one made for the task
  function void take_back_data_in(tb_dev_task task_state, tb_upiu upiu);
    int unsigned length = upiu.segment_length();
    task_state.sent -= length;
    repeat (length) void'(task_state.cmd.read_data.pop_back());
  endfunction

  function void packet_dropped(tb_upiu upiu);
    cut++;
  endfunction

  // TO THE HOST
  // Called once a cycle. A new packet is prepared only while fewer than two
  // wait, so tags interleave on the link instead of queueing up in order.
  function void tick(longint unsigned cycle);
    int candidates[$];
    now = cycle;
    while (tm_waiting.size() > 0 && tm_waiting[0].due <= now) begin
      tb_dev_tm request = tm_waiting.pop_front();
      push(request.answer);
    end
    if (out_q.size() >= 2) return;
    foreach (live[tag]) if (can_send(live[tag])) candidates.push_back(tag);
    if (candidates.size() == 0) return;
    send_next(live[candidates[rng.range(0, candidates.size() - 1)]]);
  endfunction

  local function bit can_send(tb_dev_task task_state);
    if (task_state.cmd.manual || task_state.held || silent) return 1'b0;
    if (task_state.answer_queued || task_state.ready_cycle > now) return 1'b0;
    if (task_state.direction == DirWrite && task_state.received < task_state.transfer)
      return task_state.granted < task_state.transfer && task_state.grant_end.size() < grant_limit;
    return 1'b1;
  endfunction

  local function void send_next(tb_dev_task task_state);
    task_state.ready_cycle = now + longint'(rng.range(0, packet_gap_max));
    if (task_state.direction == DirRead && task_state.sent < task_state.transfer)
      push(make_data_in(task_state, task_state.transfer - task_state.sent));
    else if (task_state.direction == DirWrite && task_state.received < task_state.transfer)
      push(make_rtt(task_state, grant_sizes[task_state.grant_index % grant_sizes.size()]));
    else
      push(make_answer(task_state));
  endfunction

  // PACKET BUILDERS
  // Each moves the tag's state as if the packet had been sent, so the test
  // that drives a manual command uses them the same way.
  function tb_upiu make_data_in(tb_dev_task task_state, int unsigned length);
    tb_upiu upiu;
    tb_cmd cmd = task_state.cmd;
    longint unsigned base = longint'(cmd.lba()) * longint'(block_bytes) + longint'(task_state.sent);
    bit [7:0] payload[$];
    if (length > din_segment && !cmd.manual) length = din_segment;
    for (int i = 0; i < int'(length); i++) begin
      bit [7:0] value = read_storage(task_state.lun, base + longint'(i));
      payload.push_back(value);
      cmd.read_data.push_back(value);
    end
    upiu = tb_upiu::make(TypeDataIn, 8'h00, task_state.lun, task_state.tag);
    upiu.set_word2(task_state.sent);
    upiu.set_data(payload);
    task_state.sent += length;
    data_in_packets++;
    return upiu;
  endfunction

  function tb_upiu make_rtt(tb_dev_task task_state, int unsigned length);
    tb_upiu upiu;
    task_state.grant_index++;
    if (!task_state.cmd.manual && length > task_state.transfer - task_state.granted) length = task_state.transfer - task_state.granted;
    upiu = tb_upiu::make(TypeRtt, 8'h00, task_state.lun, task_state.tag);
    upiu.set_word2(task_state.granted);
    upiu.set_word3(length);
    task_state.granted += length;
    task_state.grant_end.push_back(task_state.granted);
    task_state.grant_made[task_state.granted] = now;
    rtt_packets++;
    count_grants(task_state);
    return upiu;
  endfunction

  local function void count_grants(tb_dev_task task_state);
    int unsigned total = 0;
    if (task_state.grant_end.size() > most_grants_tag) most_grants_tag = task_state.grant_end.size();
    foreach (live[tag]) total += live[tag].grant_end.size();
    if (total > most_grants) most_grants = total;
  endfunction

  function tb_upiu make_answer(tb_dev_task task_state);
    task_state.answer_queued = 1'b1;
    task_state.cmd.answer = task_state.answer;
    return task_state.answer;
  endfunction

  // A packet that moves no state, with a recognizable payload
  static function tb_upiu stray(bit [7:0] kind, bit [7:0] lun, bit [7:0] tag, int unsigned offset, int unsigned length);
    tb_upiu upiu = tb_upiu::make(kind, 8'h00, lun, tag);
    bit [7:0] payload[$];
    for (int i = 0; i < int'(length); i++) payload.push_back(8'(i * 7 + 1));
    upiu.set_word2(offset);
    if (kind == TypeRtt) upiu.set_word3(length);
    else if (length > 0) upiu.set_data(payload);
    return upiu;
  endfunction

  // The tag is free for reuse once its answer has left the link model.
  function void packet_sent(tb_upiu upiu);
    int tag = int'(upiu.tag());
    delivered++;
    if (upiu.kind() == TypeTmResponse || (upiu.kind() == TypeReject && upiu.get8(16) == TypeTmRequest)) begin
      foreach (tm_requests[i]) begin
        if (tm_requests[i].answer == upiu) begin
          tm_requests[i].delivered = 1'b1;
        end
      end
      return;
    end
    if ((upiu.kind() == TypeResponse || upiu.kind() == TypeReject || upiu.kind() == TypeNopIn || upiu.kind() == TypeQueryResponse)
        && live.exists(tag) && (live[tag].answer == upiu || live[tag].cmd.answer == upiu)) begin
      live[tag].cmd.answer_delivered = 1'b1;
      answered[tag] = live[tag];
      live.delete(tag);
    end
  endfunction
endclass
