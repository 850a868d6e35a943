  // QUERY WRITE HELPERS
  function tb_cmd query_write(int sq, bit [7:0] lun, int unsigned lengths[$], int unsigned response_length = 64);
    tb_cmd cmd = host.query(sq, lun, 8'h81, response_length);
    cmd.desc.direction = DirWrite;
    foreach (lengths[e]) cmd.desc.expected_length += lengths[e];
    small_scatter(cmd, lengths);
    return cmd;
  endfunction

  function void random_lengths(int unsigned total, int unsigned longest, ref int unsigned lengths[$]);
    int unsigned left = total;
    lengths.delete();
    while (left > 0) begin
      int unsigned length = rng.range(1, longest);
      if (length > left) length = left;
      lengths.push_back(length);
      left -= length;
    end
  endfunction

  function void slow_entries(tb_cmd cmd);
    foreach (cmd.entries[e]) g_cfg.add_slow(cmd.entries[e].address, 64'(cmd.entries[e].length));
  endfunction

  // Waits until every posted descriptor of the queue has been read.
  task wait_fetched(int sq);
    int unsigned polls = 0;
    while (host.sq_freed[sq] != host.sq_posted[sq] && polls < 2000) begin
      host.read_sq_head(sq);
      polls++;
    end
    tb_log::check(host.sq_freed[sq] == host.sq_posted[sq], $sformatf("SQ %0d descriptors not read after %0d polls", sq, polls));
  endtask

  // Waits until the watched read has returned, then a margin.
  task wait_read(int unsigned margin);
    int unsigned cycles = 0;
    while (!g_cfg.watch_read_done && cycles < 100000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(g_cfg.watch_read_done, "a watched scatter list read did not return");
    repeat (margin) @(negedge vif.clk);
  endtask

  // QUERY WRITE CASES
  task query_write_cases();
    localparam int unsigned SmallSegment = 512;
    localparam int unsigned ErrorOffset = 60001;
    int unsigned lengths[$];
    tb_cmd exact;
    tb_cmd longer;
    tb_cmd early_error;
    tb_cmd rtt_target;
    tb_cmd query_read;
    tb_cmd late_error;
    tb_cmd flowing;
    tb_cmd behind[$];
    tb_cmd second;
    tb_cmd last;
    bit last_behind_second;
    int unsigned cycles;
    tb_dev_task task_state;
    int unsigned passed;
    bit [7:0] tag;

    check_reset_values();
    set_limits(256, SmallSegment, 4);
    host.setup_cq(0, 64, 1'b0);
    host.setup_sq(0, 0, 16);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();

    // Exactly DOUT_SEG over five odd entries, one byte longer, and a read
    // error on the first data byte, which stops the request before its header
    exact = query_write(0, 8'h00, '{1, 77, 200, 3, 231});
    longer = query_write(0, 8'h00, '{256, 257});
    longer.not_sent = 1'b1;
    longer.expected_error = 8'h05;
    early_error = query_write(0, 8'h00, '{100, 412});
    early_error.not_sent = 1'b1;
    early_error.expected_error = 8'h20;
    g_cfg.add_error(early_error.entries[0].address, 1, 2'b10, 1'b1, 1'b0);
    host.submit(exact);
    host.submit(longer);
    host.submit(early_error);
    wait_completed(exact);
    wait_completed(longer);
    wait_completed(early_error);
    expect_log(8'h20, -1, 1, 2, "a read error on the first data of a Query write");
    tb_log::check(early_error.times_sent == 0 && longer.times_sent == 0, "a Query write that must not be sent reached the device");
    g_cfg.error_ranges.delete();

    // RTT and Data In for a Query write tag
    rtt_target = query_write(0, 8'h00, '{19, 237});
    rtt_target.manual = 1'b1;
    rtt_target.expected_error = 8'h10;
    host.submit(rtt_target);
    wait_task(rtt_target, task_state);
    device.push(tb_device::stray(TypeRtt, task_state.lun, task_state.tag, 0, 256));
    wait_delivered();
    expect_log(8'h10, task_state.tag, 1, 1, "an RTT for a Query write");
    device.push(tb_device::stray(TypeDataIn, task_state.lun, task_state.tag, 0, 64));
    wait_delivered();
    expect_log(8'h10, task_state.tag, 1, 1, "a Data In for a Query write");
    device.push(device.make_answer(task_state));
    wait_completed(rtt_target);

    // Data In for a Query read tag, which lands nowhere
    query_read = host.query(0, 8'h00, 8'h01, 96);
    query_read.manual = 1'b1;
    query_read.expected_error = 8'h10;
    host.submit(query_read);
    wait_task(query_read, task_state);
    device.push(tb_device::stray(TypeDataIn, task_state.lun, task_state.tag, 0, 64));
    wait_delivered();
    expect_log(8'h10, task_state.tag, 1, 1, "a Data In for a Query read");
    device.push(device.make_answer(task_state));
    wait_completed(query_read);

    // A read error late in a 64 KiB Query write, returned late. The engine
    // either never sends the request or pads it with zeros from the error on.
    set_segment(65536);
    random_lengths(65536, 9000, lengths);
    late_error = query_write(0, 8'h00, lengths);
    late_error.manual = 1'b1;
    late_error.lenient_data = 1'b1;
    late_error.may_stay_unsent = 1'b1;
    late_error.response_dropped = 1'b1;
    late_error.expected_error = 8'h20;
    g_cfg.add_error(late_error.address_of(ErrorOffset), 1, 2'b10, 1'b1, 1'b0);
    g_cfg.add_slow(late_error.address_of(ErrorOffset), 1);
    host.submit(late_error);
    cycles = 0;
    while (late_error.times_sent == 0 && !late_error.completed && cycles < 60000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(late_error.times_sent == 1 || late_error.completed, "a 64 KiB Query write with a late read error neither sent nor completed");
    if (late_error.times_sent == 1) begin
      tb_upiu packet = late_error.data_out_log[0];
      int unsigned bad = 0;
      string first_bad = "";
      tag = packet.tag();
      for (int unsigned b = 0; b < packet.data_bytes(); b++) begin
        bit [7:0] value = packet.data(int'(b));
        bit [7:0] source = late_error.write_data[b];
        bit wrong;
        if (b >= ErrorOffset) wrong = value != 8'h00;
        else if (b + 256 <= ErrorOffset) wrong = value != source;
        else wrong = value != source && value != 8'h00;
        if (wrong && bad == 0) first_bad = $sformatf(", first at byte %0d: 0x%02x, source 0x%02x", b, value, source);
        if (wrong) bad++;
      end
      tb_log::check(bad == 0, $sformatf("Query write data: %0d bytes neither the source data nor the zero fill after the error at %0d%s",
                                        bad, ErrorOffset, first_bad));
      wait_task(late_error, task_state);
      device.push(device.make_answer(task_state));
      wait_completed(late_error);
      expect_log(8'h20, tag, 1, 2, "a read error after the Query Request header");
      expect_log(8'h24, tag, 1, 4, "the zero fill of a Query Request");
    end else begin
      wait_completed(late_error);
      expect_log(8'h20, -1, 1, 2, "a late read error of a Query write never sent");
    end
    tb_log::info($sformatf("query_write_cases: Query write with a read error at byte %0d %s", ErrorOffset,
                           late_error.times_sent == 1 ? "sent padded with zeros" : "not sent"));
    g_cfg.error_ranges.delete();
    g_cfg.slow_ranges.delete();

    // Commands and a NOP OUT that become ready behind a Query write whose
    // data is slow leave first. A second Query write waits for the first
    // one's data, and so does a Command ready behind it. Each step waits for
    // the scatter list read before it, which makes a Query write ready.
    set_segment(8192);
    flowing = query_write(0, 8'h00, '{1000, 3000, 4192});
    slow_entries(flowing);
    g_cfg.slow_latency = 4000;
    g_cfg.watch_read(flowing.desc.scatter_address, 64'(flowing.desc.scatter_count) * 64'(ScatterEntryBytes));
    host.submit(flowing);
    wait_read(200);
    behind.push_back(host.test_unit_ready(0, 8'h01, 32));
    behind.push_back(host.verify10(0, 8'h01, take_lba(1), 1, 32));
    behind.push_back(host.nop_out(0, 8'h02, 32));
    behind.push_back(host.test_unit_ready(0, 8'h83, 32));
    behind.push_back(host.test_unit_ready(0, 8'h04, 32));
    second = query_write(0, 8'h00, '{64, 136});
    last = host.test_unit_ready(0, 8'h05, 32);
    foreach (behind[i]) host.submit(behind[i], 1'b0);
    g_cfg.watch_read(second.desc.scatter_address, 64'(second.desc.scatter_count) * 64'(ScatterEntryBytes));
    host.submit(second);
    wait_read(200);
    last_behind_second = flowing.times_sent == 0;
    host.submit(last);
    cycles = 0;
    while (flowing.times_sent == 0 && last.times_sent == 0 && cycles < 40000) begin
      @(negedge vif.clk);
      cycles++;
    end
    passed = 0;
    foreach (behind[i]) begin
      if (behind[i].times_sent > 0) passed++;
      else tb_log::info($sformatf("query_write_cases: %s had not reached the device when the slow Query write did", behind[i].describe()));
    end
    tb_log::info($sformatf("query_write_cases: at the slow Query write's arrival the second Query write was %0s and the Command behind it %0s",
                           second.times_sent > 0 ? "sent" : "not sent", last.times_sent > 0 ? "sent" : "not sent"));
    $display("measure query_write_cases commands_ahead_of_slow_query_write=%0d of %0d", passed, behind.size());
    tb_log::check(passed == behind.size(), $sformatf("%0d of %0d commands ready behind a Query write with slow data left before it",
                                                     passed, behind.size()));
    tb_log::check(flowing.times_sent == 1 && second.times_sent == 0,
                  "the second Query write left before the first Query write's data was read");
    if (last_behind_second)
      tb_log::check(last.times_sent == 0, "a Command ready behind the second Query write left before the first Query write's data was read");
    else
      tb_log::info("query_write_cases: the first Query write left before the second one was ready, so the Command behind it is not checked");
    g_cfg.slow_ranges.delete();

    finish_tm(400000);
    expect_log_empty("Query write cases");
  endtask

  // QUERY WRITE WAITING FOR ITS DATA AT AN ABORT OR RESET
  // Abort Task of a Query ends locally and resets scope only commands that
  // were sent, so the Query write goes on. An escalated Query write is scoped
  // by Target Reset before it is sent and is dropped.
  task query_write_abort();
    tb_cmd query;
    tb_cmd held;
    realtime start;
    tm_setup();
    g_cfg.slow_latency = 3000;

    // Abort Task
    query = query_write(0, 8'h00, '{1000, 2001, 1095});
    slow_entries(query);
    host.submit(query);
    wait_fetched(0);
    repeat (300) @(negedge vif.clk);
    tb_log::check(query.times_sent == 0, "a Query write left before its data was read");
    host.ring_slot_for(0, TmFunctionAbortTask, query);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, query, ResponseNotFound));
    wait_slot_idle(0);
    expect_slot(0, ResponseNotFound, "an Abort Task naming a waiting Query write");
    tb_log::check(device.tm_count(0) == 0, "an Abort Task naming a Query reached the link");
    wait_completed(query, 40000);
    tb_log::check(query.times_sent == 1 && !model.engine_answered(query), "the Query write did not end with its own answer");
    g_cfg.slow_ranges.delete();

    // Logical Unit Reset of the Query's LUN byte, with a sent SCSI command
    device.held_luns[2] = 1'b1;
    held = host.test_unit_ready(0, 8'h02, 32);
    submit_held('{held});
    query = query_write(0, 8'h02, '{4096});
    slow_entries(query);
    host.submit(query);
    wait_fetched(0);
    repeat (300) @(negedge vif.clk);
    tb_log::check(query.times_sent == 0, "a Query write left before its data was read");
    host.ring_slot(1, TmFunctionLuReset, 8'h02);
    void'(model.expect_tm(1, TmFunctionLuReset));
    wait_slot_idle(1);
    expect_slot(1, TmServiceComplete, "a Logical Unit Reset next to a waiting Query write");
    device.release_lun(8'h02);
    wait_completed(held);
    wait_completed(query, 40000);
    tb_log::check(model.engine_answered(held), "the sent SCSI command escaped the reset");
    tb_log::check(query.times_sent == 1 && !model.engine_answered(query), "the Query write did not end with its own answer");
    g_cfg.slow_ranges.delete();

    // Escalation of a Query write still waiting for its data
    set_timers(256, 4, 64);
    g_cfg.slow_latency = 20000;
    query = query_write(0, 8'h00, '{333, 3000});
    slow_entries(query);
    query.expected_error = 8'h44;
    model.expect_engine_answer(query, ResponseAborted);
    void'(model.expect_tm_for(EscalationSlot, TmFunctionTargetReset, query));
    host.submit(query);
    start = $realtime;
    wait_completed(query, 200000);
    tb_log::info($sformatf("query_write_abort: escalated Query write completed %0d cycles after it was posted",
                           cycles_between(start, $realtime)));
    tb_log::check(query.times_sent == 0, "an escalated Query write was sent after its Target Reset scoped it");
    expect_log(8'h44, -1, -1, SourceRecovery, "the timeout of a waiting Query write");
    set_timers(256, 0, 1024);
    g_cfg.slow_ranges.delete();

    finish_tm(200000);
    tb_log::check(device.tm_count(EscalationSlot) == 1 && device.last_tm(EscalationSlot).function_code == TmFunctionTargetReset,
                  "escalation of a Query did not start at Target Reset");
    expect_log_empty("aborts and resets next to Query writes");
  endtask

  // QUERY WRITE ANSWERED WHILE ITS DATA STREAMS
  // The Query Response is put at the head of the device queue, so it waits
  // for one packet at most. For the late landing the device goes quiet first,
  // because a Data In ahead of the answer would carry it past the last beat.
  typedef struct {
    tb_cmd cmd;
    bit [7:0] tag;
    longint unsigned entry_at;
  } early_query_t;

  localparam int AnswerAfterHeader = 0;
  localparam int AnswerMidSegment = 1;
  localparam int AnswerNearEnd = 2;

  function tb_upiu early_query_answer(tb_cmd cmd, bit [7:0] tag, int variant);
    tb_upiu answer = tb_upiu::make(TypeQueryResponse, 8'h00, 8'h00, tag);
    bit [7:0] payload[$];
    answer.bytes[4] = cmd.desc.query_function;
    answer.bytes[16] = 8'(cmd.serial);
    case (variant)
      1: begin
        answer.bytes[1] = FlagUnderflow;
        answer.set_response(8'h01);
        answer.set_word1(rng.range(1, cmd.desc.expected_length));
      end
      2: begin
        answer.set_status(8'h02);
        for (int i = 0; i < 20; i++) payload.push_back(8'(cmd.serial * 3 + i));
        answer.set_data(payload);
      end
      default: ;
    endcase
    return answer;
  endfunction

  function int find_tx_packet(int unsigned first, bit [7:0] kind);
    for (int i = int'(first); i < g_perf_monitor.tx_packets.size(); i++)
      if (g_perf_monitor.tx_packets[i].kind == kind) return i;
    return -1;
  endfunction

  task query_write_early_answer();
    localparam int unsigned Rounds = 9;
    early_query_t queries[$];
    int unsigned reused = 0;

    g_cfg.watchdog_cycles = 4_000_000;
    g_cfg.latency_jitter = 40;
    g_cfg.tx_ready_percent = 50;
    device.din_segment = 512;
    check_reset_values();
    set_limits(256, 8192, 4);
    host.setup_cq(0, 64, 1'b0);
    host.setup_sq(0, 0, 16);
    host.setup_sq(1, 0, 300);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
    g_perf_monitor.log_axi = 1'b1;
    g_perf_monitor.log_tx = 1'b1;
    g_perf_monitor.log_rx = 1'b1;

    for (int round = 0; round < int'(Rounds); round++) begin
      early_query_t query;
      early_query_round(round % 3, round / 3, query);
      if (query.cmd != null) queries.push_back(query);
    end

    // Every tag handed out again
    g_cfg.tx_ready_percent = 100;
    fill_every_tag(1, 8'h08);
    foreach (queries[i]) begin
      bit seen = 1'b0;
      foreach (g_perf_monitor.tx_packets[p]) begin
        tb_perf_monitor::packet_t packet = g_perf_monitor.tx_packets[p];
        if (packet.tag == queries[i].tag && packet.first_cycle > queries[i].entry_at
            && (packet.kind == TypeCommand || packet.kind == TypeQueryRequest || packet.kind == TypeNopOut))
          seen = 1'b1;
      end
      if (seen) reused++;
      tb_log::check(seen, $sformatf("tag %0d of %s never carried a later request", queries[i].tag, queries[i].cmd.describe()));
    end
    tb_log::info($sformatf("query_write_early_answer: %0d of %0d Query write tags reused", reused, queries.size()));
    finish_tm();
  endtask

  task early_query_round(int landing, int variant, output early_query_t result);
    localparam int unsigned QuietBeats = 200;
    localparam int unsigned NearEndBeats = 16;
    int unsigned lengths[$];
    int unsigned total = rng.range(3000, 8192);
    int unsigned left = total;
    int unsigned request_beats;
    int unsigned trigger;
    int unsigned first_packet = g_perf_monitor.tx_packets.size();
    int unsigned first_rx = g_perf_monitor.rx_packets.size();
    string where;
    tb_cmd query;
    tb_cmd others[$];
    tb_upiu answer;
    tb_dev_task task_state;
    tb_perf_monitor::packet_t request;
    int request_index = -1;
    bit [7:0] tag;
    int unsigned cycles = 0;
    longint unsigned pushed_at = 0;
    int unsigned pushed_beat = 0;
    longint unsigned answer_at = 0;
    int unsigned landed_beat = 0;
    longint unsigned entry_at;
    longint unsigned drained = 0;
    longint unsigned response_done = 0;
    int unsigned reads_after_answer = 0;
    int unsigned late_reads = 0;
    int unsigned after_entry = 0;

    result.cmd = null;
    while (left > 0) begin
      int unsigned piece = rng.range(64, 120);
      if (piece > left) piece = left;
      lengths.push_back(piece);
      left -= piece;
    end
    query = query_write(0, 8'h00, lengths);
    query.manual = 1'b1;
    request_beats = 4 + (total + 7) / 8;
    case (landing)
      AnswerAfterHeader: trigger = 4;
      AnswerMidSegment: trigger = request_beats / 2;
      default: trigger = request_beats - NearEndBeats;
    endcase
    where = $sformatf("query_write_early_answer: %0d-byte Query write over %0d entries, answer %0d", total, lengths.size(),
                      variant);

    // Commands on other tags around the Query write
    others.push_back(host.read10(0, 8'h01, take_lba(3), 3, 40));
    others.push_back(short_entry_command(0, DirWrite, 8'h03, 8192, 64, 120, 40));
    foreach (others[i]) host.submit(others[i]);
    host.submit(query);
    others.push_back(short_entry_command(0, DirRead, 8'h02, 8192, 64, 120, 40));
    others.push_back(host.write10(0, 8'h04, take_lba(2), 2, 40));
    others.push_back(host.test_unit_ready(0, 8'h05, 32));
    for (int i = 2; i < others.size(); i++) host.submit(others[i]);

    // Answer at the chosen beat
    while (answer_at == 0 && cycles < 400000) begin
      @(negedge vif.clk);
      cycles++;
      if (request_index < 0) request_index = find_tx_packet(first_packet, TypeQueryRequest);
      if (request_index < 0) continue;
      request = g_perf_monitor.tx_packets[request_index];
      tag = request.tag;
      if (landing == AnswerNearEnd && request.beats + QuietBeats >= request_beats) device.silent = 1'b1;
      if (pushed_at == 0 && request.last_cycle == 0 && request.beats >= trigger) begin
        answer = early_query_answer(query, tag, variant);
        query.answer = answer;
        device.out_q.push_front(answer);
        device.pushed++;
        pushed_at = g_perf_monitor.cycle;
        pushed_beat = request.beats;
      end
      if (pushed_at == 0 && request.last_cycle != 0) break;
      for (int i = int'(first_rx); i < g_perf_monitor.rx_packets.size(); i++) begin
        tb_perf_monitor::packet_t packet = g_perf_monitor.rx_packets[i];
        if (pushed_at != 0 && packet.kind == TypeQueryResponse && packet.tag == tag && packet.last_cycle >= pushed_at) begin
          answer_at = packet.last_cycle;
          landed_beat = request.beats;
        end
      end
    end
    device.silent = 1'b0;
    if (answer_at == 0) begin
      tb_log::error($sformatf("%s: no answer sent at beat %0d (Query Request %0sseen)", where, trigger,
                              request_index < 0 ? "not " : ""));
      return;
    end

    // The device takes the request at its last beat, and its task is
    // answered already.
    task_state = null;
    cycles = 0;
    while (task_state == null && cycles < 100000) begin
      @(negedge vif.clk);
      cycles++;
      task_state = device.find(query);
    end
    tb_log::check(task_state != null, $sformatf("%s: the Query Request never ended on the link", where));
    if (task_state != null) begin
      task_state.answer = answer;
      task_state.answer_queued = 1'b1;
      device.answered[int'(task_state.tag)] = task_state;
      device.live.delete(int'(task_state.tag));
      query.answer_delivered = 1'b1;
      tb_log::check(task_state.tag == tag, $sformatf("%s: answered tag %0d, the device took the request on tag %0d", where, tag,
                                                     task_state.tag));
    end

    wait_completed(query, 400000);
    foreach (others[i]) wait_completed(others[i], 400000);
    repeat (200) @(negedge vif.clk);

    // The request still ends whole after the answer
    request = g_perf_monitor.tx_packets[request_index];
    tb_log::check(answer_at < request.last_cycle && landed_beat > 4 && landed_beat < request_beats,
                  $sformatf("%s: answer taken at cycle %0d, beat %0d of the request, which ran from cycle %0d to %0d", where,
                            answer_at, landed_beat, request.first_cycle, request.last_cycle));
    tb_log::check(request.beats == request_beats && query.times_sent == 1 && query.data_out_bytes == total,
                  $sformatf("%s: request of %0d beats carrying %0d bytes, sent %0d times, expected %0d beats", where,
                            request.beats, query.data_out_bytes, query.times_sent, request_beats));

    // Reads of the tag after the answer only serve the request on the link,
    // and the entry waits for them and for the response buffer.
    entry_at = entry_write_cycle(query);
    tb_log::check(entry_at != 0, $sformatf("%s: entry write not found", where));
    foreach (g_perf_monitor.ar_trace[i]) begin
      tb_perf_monitor::access_t access = g_perf_monitor.ar_trace[i];
      bit list = touches_list(query, access);
      if (!list && !touches_data(query, access)) continue;
      if (list && access.cycle > answer_at) reads_after_answer++;
      if (access.cycle >= request.last_cycle) late_reads++;
      if (entry_at != 0 && access.cycle >= entry_at) after_entry++;
      if (access.done_cycle == 0) drained = 64'hFFFF_FFFF;
      else if (access.done_cycle > drained) drained = access.done_cycle;
    end
    foreach (g_perf_monitor.aw_trace[i])
      if (touches_response(query, g_perf_monitor.aw_trace[i]) && g_perf_monitor.aw_trace[i].cycle > answer_at
          && g_perf_monitor.aw_trace[i].done_cycle > response_done)
        response_done = g_perf_monitor.aw_trace[i].done_cycle;
    tb_log::check(late_reads == 0, $sformatf("%s: %0d list or data reads started after the request's last beat", where, late_reads));
    tb_log::check(after_entry == 0, $sformatf("%s: %0d list or data reads after the entry write", where, after_entry));
    tb_log::check(entry_at > drained && entry_at > request.last_cycle,
                  $sformatf("%s: entry written at cycle %0d, reads drained at %0d, last request beat at %0d", where, entry_at,
                            drained, request.last_cycle));
    tb_log::check(response_done != 0 && entry_at > response_done,
                  $sformatf("%s: entry written at cycle %0d, response buffer acknowledged at %0d", where, entry_at, response_done));

    tb_log::info($sformatf("%s: tag %0d, answer pushed at beat %0d and taken at beat %0d of %0d, %0d list reads after it, entry %0d cycles after the last beat",
                           where, tag, pushed_beat, landed_beat, request_beats, reads_after_answer,
                           longint'(entry_at) - longint'(request.last_cycle)));
    result.cmd = query;
    result.tag = tag;
    result.entry_at = entry_at;
  endtask
