  task run_recovery(string name, output bit found);
    found = 1'b1;
    case (name)
      "device_lost_prefetch": device_lost_prefetch();
      "dout_answer_list_refill": dout_answer_list_refill();
      default: found = 1'b0;
    endcase
  endtask

  // SHORT ENTRIES AND ADDRESS WATCH
  // Lengths are whole blocks, so the device reports no overflow.
  function tb_cmd short_entry_command(int sq, bit [1:0] direction, bit [7:0] lun, int unsigned length,
                                      int unsigned shortest, int unsigned longest, int unsigned response_length);
    int unsigned blocks = length / device.block_bytes;
    int unsigned left = length;
    int unsigned lengths[$];
    tb_cmd cmd = host.new_command(sq, direction == DirWrite ? OpWrite10 : OpRead10, lun, take_lba(blocks), blocks, direction,
                                  length, response_length);
    while (left > 0) begin
      int unsigned piece = rng.range(shortest, longest);
      if (piece > left) piece = left;
      lengths.push_back(piece);
      left -= piece;
    end
    cmd.entries.delete();
    cmd.write_data.delete();
    small_scatter(cmd, lengths);
    return cmd;
  endfunction

  static function bit overlaps(longint unsigned low, longint unsigned high, longint unsigned other_low,
                               longint unsigned other_high);
    return low < other_high && other_low < high;
  endfunction

  static function longint unsigned access_low(tb_perf_monitor::access_t access);
    return access.address & ~64'hF;
  endfunction

  static function longint unsigned access_high(tb_perf_monitor::access_t access);
    return access_low(access) + 64'(access.beats) * 64'd16;
  endfunction

  static function longint unsigned list_end(tb_cmd cmd);
    return cmd.desc.scatter_address + 64'(cmd.entries.size()) * 64'(ScatterEntryBytes);
  endfunction

  static function bit touches_list(tb_cmd cmd, tb_perf_monitor::access_t access);
    return cmd.entries.size() > 0 && overlaps(access_low(access), access_high(access), cmd.desc.scatter_address, list_end(cmd));
  endfunction

  static function bit touches_data(tb_cmd cmd, tb_perf_monitor::access_t access);
    foreach (cmd.entries[e])
      if (overlaps(access_low(access), access_high(access), cmd.entries[e].address,
                   cmd.entries[e].address + 64'(cmd.entries[e].length)))
        return 1'b1;
    return 1'b0;
  endfunction

  static function bit touches_response(tb_cmd cmd, tb_perf_monitor::access_t access);
    return cmd.desc.response_length > 0
           && overlaps(access_low(access), access_high(access), cmd.desc.response_address,
                       cmd.desc.response_address + 64'(cmd.desc.response_length));
  endfunction

  // Transfer offset of a host byte, or -1 outside the list
  static function longint transfer_offset(tb_cmd cmd, longint unsigned address);
    longint unsigned position = 0;
    foreach (cmd.entries[e]) begin
      if (address >= cmd.entries[e].address && address < cmd.entries[e].address + 64'(cmd.entries[e].length))
        return longint'(position + address - cmd.entries[e].address);
      position += 64'(cmd.entries[e].length);
    end
    return -1;
  endfunction

  static function int entry_index(tb_cmd cmd, int unsigned offset);
    foreach (cmd.entries[e]) begin
      if (offset < cmd.entries[e].length) return e;
      offset -= cmd.entries[e].length;
    end
    return -1;
  endfunction

  // Cycle of the AW that wrote the command's entry, 0 when not found. The
  // entry is found in the ring, and the slot's last write is its own while
  // the ring has not wrapped onto it again.
  function longint unsigned entry_write_cycle(tb_cmd cmd);
    longint unsigned slot_address = 0;
    longint unsigned cycle = 0;
    int cq = cmd.cq;
    for (int unsigned i = 0; i < host.cq_size[cq]; i++) begin
      longint unsigned address = host.cq_base[cq] + 64'(i) * 64'(CplBytes);
      bit [7:0] kind_byte = g_mem.read8(address + 64'd3);
      if (g_mem.read_le(address, 2) == 64'(cmd.desc.command_id) && kind_byte[3:1] == 3'd0)
        slot_address = address;
    end
    foreach (g_perf_monitor.aw_trace[i])
      if (g_perf_monitor.aw_trace[i].address == slot_address) cycle = g_perf_monitor.aw_trace[i].cycle;
    return cycle;
  endfunction

  function int unsigned reads_of(tb_cmd cmd, longint unsigned after);
    int unsigned count = 0;
    foreach (g_perf_monitor.ar_trace[i])
      if (g_perf_monitor.ar_trace[i].cycle > after && (touches_list(cmd, g_perf_monitor.ar_trace[i])
                                                       || touches_data(cmd, g_perf_monitor.ar_trace[i])))
        count++;
    return count;
  endfunction

  function int unsigned writes_of(tb_cmd cmd);
    int unsigned count = 0;
    foreach (g_perf_monitor.aw_trace[i])
      if (touches_data(cmd, g_perf_monitor.aw_trace[i]) || touches_response(cmd, g_perf_monitor.aw_trace[i])) count++;
    return count;
  endfunction

  function longint unsigned read_cycle_at(longint unsigned address, output longint unsigned done_cycle);
    done_cycle = 0;
    foreach (g_perf_monitor.ar_trace[i]) begin
      if (g_perf_monitor.ar_trace[i].address == address) begin
        done_cycle = g_perf_monitor.ar_trace[i].done_cycle;
        return g_perf_monitor.ar_trace[i].cycle;
      end
    end
    return 0;
  endfunction

  // EVERY TAG HANDED OUT AGAIN
  // A command is held on every tag at once, so each tag number is reused
  // whatever order the allocator keeps. Every fourth one moves data through
  // short entries.
  task fill_every_tag(int sq, bit [7:0] lun);
    tb_cmd cmds[$];
    int unsigned cycles = 0;
    device.held_luns[int'(lun)] = 1'b1;
    for (int i = 0; i < 256; i++) begin
      tb_cmd cmd;
      case (i % 8)
        1: cmd = short_entry_command(sq, DirRead, lun, 4096, 16, 400, 0);
        5: cmd = short_entry_command(sq, DirWrite, lun, 4096, 16, 400, 0);
        default: cmd = host.test_unit_ready(sq, lun, i % 3 == 0 ? 24 : 0);
      endcase
      cmds.push_back(cmd);
      host.submit(cmd, i % 16 == 15 || i == 255);
    end
    while (device.live.num() < 256 && cycles < 200000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(device.live.num() == 256, $sformatf("%0d of 256 tags live at the device at once", device.live.num()));
    device.release_lun(lun);
    foreach (cmds[i]) wait_completed(cmds[i], 400000);
  endtask

  // DEVICE LOST WITH DESCRIPTORS PREFETCHED
  // TAG_LIMIT 2 keeps four data commands in the prefetch buffer behind two
  // silent ones, which the ladder takes to the device-lost verdict. Two more
  // descriptor reads are slowed so they land after the verdict.
  task device_lost_prefetch();
    localparam int unsigned ReadAhead = 200;   // before the earliest verdict after the Target Reset
    tb_cmd held[$];
    tb_cmd prefetched[$];
    tb_cmd landing[$];
    tb_cmd lost[$];
    tb_cmd posted_fatal[$];
    tb_cmd escalated;
    tb_dev_tm request;
    log_item_t logs[$];
    longint unsigned reset_at = 0;
    longint unsigned fatal_seen = 0;
    longint unsigned recovered_at;
    longint unsigned landing_slot;
    int unsigned quiet_packets = 0;
    bit [31:0] value;

    g_cfg.watchdog_cycles = 1_500_000;
    check_reset_values();
    set_limits(2, 8192, 4);
    set_timers(256, 4, 1);
    host.setup_cq(0, 64, 1'b0);
    host.setup_sq(0, 0, 32);
    host.setup_sq(1, 0, 300);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
    device.silent = 1'b1;
    device.tm_policy[EscalationSlot] = TmAnswerNever;
    g_perf_monitor.log_axi = 1'b1;
    g_perf_monitor.log_tx = 1'b1;

    // Two live tags, then four descriptors waiting for a tag
    held.push_back(short_entry_command(0, DirRead, 8'h00, 8192, 64, 200, 48));
    held.push_back(short_entry_command(0, DirWrite, 8'h01, 8192, 64, 200, 48));
    foreach (held[i]) begin
      model.expect_engine_answer(held[i], ResponseDeviceLost);
      held[i].expected_error = 8'h44;
      logs.push_back('{code: 8'h44, tag: -1, source: SourceRecovery});
    end
    submit_held(held);
    for (int i = 0; i < 4; i++) prefetched.push_back(short_entry_command(0, i % 2 == 0 ? DirRead : DirWrite, 8'(i + 2), 4096, 64, 200, 40));
    foreach (prefetched[i]) begin
      model.expect_engine_answer(prefetched[i], ResponseDeviceLost);
      prefetched[i].dropped = 1'b1;
      host.submit(prefetched[i]);
    end

    // Abort Task, Logical Unit Reset and Target Reset, all timed out
    wait_request(EscalationSlot, request, 0, 40000);
    escalated = request.target;
    if (escalated == null) $fatal(1, "escalation aborts a tag the device never saw");
    tb_log::check(escalated == held[0] || escalated == held[1], $sformatf("escalation aborts %s", escalated.describe()));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, escalated, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionLuReset, escalated, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionTargetReset, escalated, ResponseTimedOut));
    wait_request(EscalationSlot, request, 2, 40000);
    tb_log::check(request.function_code == TmFunctionTargetReset, $sformatf("third escalation step is %s", request.describe()));
    foreach (g_perf_monitor.tx_packets[i])
      if (g_perf_monitor.tx_packets[i].kind == TypeTmRequest) reset_at = g_perf_monitor.tx_packets[i].first_cycle;

    // Descriptors whose reads are in flight at the verdict
    landing_slot = host.sq_base[0] + 64'(host.sq_tail[0]) * 64'(DescBytes);
    g_cfg.add_slow(landing_slot, 2 * DescBytes);
    landing.push_back(short_entry_command(0, DirRead, 8'h06, 4096, 64, 200, 40));
    landing.push_back(short_entry_command(0, DirWrite, 8'h07, 4096, 64, 200, 40));
    foreach (landing[i]) begin
      model.expect_engine_answer(landing[i], ResponseDeviceLost);
      landing[i].dropped = 1'b1;
      host.submit(landing[i], i == landing.size() - 1);
    end

    for (int i = 0; i < 4000 && fatal_seen == 0; i++) begin
      regs.read(RegStatus, value);
      if (value[1]) fatal_seen = g_perf_monitor.cycle;
    end
    tb_log::check(fatal_seen != 0, "STATUS.FATAL never set after the Target Reset");

    // Posted while FATAL, so never fetched until recovery
    posted_fatal.push_back(short_entry_command(0, DirRead, 8'h04, 4096, 64, 200, 40));
    posted_fatal.push_back(short_entry_command(0, DirWrite, 8'h05, 4096, 64, 200, 40));
    foreach (posted_fatal[i]) host.submit(posted_fatal[i]);

    lost = {prefetched, landing};
    foreach (held[i]) wait_completed(held[i], 40000);
    foreach (lost[i]) wait_completed(lost[i], 40000);
    wait_tm_entries();
    repeat (3) logs.push_back('{code: 8'h42, tag: EscalationSlot, source: SourceRecovery});
    logs.push_back('{code: 8'h43, tag: -1, source: SourceRecovery});
    expect_logs(logs, "device lost");
    expect_log_empty("device lost");

    // Descriptor reads before the verdict, the slowed ones landing after it
    foreach (prefetched[i]) begin
      longint unsigned done_cycle;
      longint unsigned at = read_cycle_at(host.sq_base[0] + 64'(prefetched[i].slot) * 64'(DescBytes), done_cycle);
      tb_log::check(at != 0 && at < reset_at, $sformatf("descriptor of %s read at cycle %0d, Target Reset at %0d",
                                                       prefetched[i].describe(), at, reset_at));
    end
    foreach (landing[i]) begin
      longint unsigned done_cycle;
      longint unsigned at = read_cycle_at(host.sq_base[0] + 64'(landing[i].slot) * 64'(DescBytes), done_cycle);
      tb_log::check(at != 0 && at < reset_at + ReadAhead && done_cycle > fatal_seen,
                    $sformatf("descriptor of %s read at cycle %0d and returned at %0d, Target Reset at %0d, FATAL seen at %0d",
                              landing[i].describe(), at, done_cycle, reset_at, fatal_seen));
    end

    // Nothing read, written or sent for a command allocated while FATAL
    foreach (lost[i]) begin
      tb_log::check(reads_of(lost[i], 0) == 0, $sformatf("%s: %0d AXI reads of its list or data", lost[i].describe(),
                                                        reads_of(lost[i], 0)));
      tb_log::check(writes_of(lost[i]) == 0, $sformatf("%s: %0d AXI writes to its data or response buffer", lost[i].describe(),
                                                      writes_of(lost[i])));
      tb_log::check(lost[i].times_sent == 0, $sformatf("%s reached the device", lost[i].describe()));
    end

    // Every descriptor posted before the verdict has been read by now.
    regs.expect_read(tb_host::sq_reg(0, QPointer), 32'(held.size() + lost.size()), 32'h1_0FFF, "SQ0_HEAD after device lost");
    repeat (2000) @(negedge vif.clk);
    foreach (posted_fatal[i]) begin
      longint unsigned done_cycle;
      tb_log::check(read_cycle_at(host.sq_base[0] + 64'(posted_fatal[i].slot) * 64'(DescBytes), done_cycle) == 0
                    && !posted_fatal[i].completed, $sformatf("%s fetched while FATAL", posted_fatal[i].describe()));
    end
    regs.expect_read(tb_host::sq_reg(0, QPointer), 32'(held.size() + lost.size()), 32'h1_0FFF, "SQ0_HEAD while FATAL");

    // Recovery, with every tag free and the transmit stream quiet since the
    // Target Reset
    device.silent = 1'b0;
    device.forget_tasks();
    regs.write(RegCtrl, 32'h0);
    for (int i = 0; i < 10; i++) begin
      regs.read(RegStatus, value);
      if (value[1:0] == 2'b01) break;
    end
    tb_log::check(value[1:0] == 2'b01, $sformatf("STATUS reads 0x%08x after CTRL.ENABLE was cleared, expected IDLE only", value));
    recovered_at = g_perf_monitor.cycle;
    foreach (g_perf_monitor.tx_packets[i])
      if (g_perf_monitor.tx_packets[i].first_cycle > reset_at) quiet_packets++;
    tb_log::check(quiet_packets == 0, $sformatf("%0d packets on the transmit stream between the Target Reset and recovery", quiet_packets));
    regs.write(RegCmdTimeout, 32'h0);
    regs.write(RegTagLimit, 32'd256);
    regs.expect_read(RegTagLimit, 32'd256, 32'h1FF, "TAG_LIMIT");
    device.tag_limit = 256;
    host.enable();
    foreach (posted_fatal[i]) wait_completed(posted_fatal[i], 100000);
    fill_every_tag(1, 8'h08);
    finish_tm();
    tb_log::info($sformatf("device_lost_prefetch: Target Reset at cycle %0d, FATAL seen at %0d, recovery at %0d",
                           reset_at, fatal_seen, recovered_at));
  endtask

  // EARLY ANSWER WHILE A SEGMENT WALKS SHORT ENTRIES
  // Each round lands a CHECK CONDITION Response or an Abort Task inside a
  // Data Out segment whose entries are far shorter than its reads, so the
  // tag's cached entries are refilled several times per segment.
  task dout_answer_list_refill();
    int unsigned segment = rng.chance(50) ? 8192 : 4096;
    int unsigned shortest[4] = '{64, 64, 120, 64};
    int unsigned longest[4] = '{120, 120, 200, 200};

    g_cfg.watchdog_cycles = 3_000_000;
    g_cfg.latency_jitter = 40;
    // Short Data In packets keep the victim's answer from waiting behind one.
    device.din_segment = 512;
    check_reset_values();
    set_limits(256, segment, 4);
    host.setup_cq(0, 64, 1'b0);
    host.setup_sq(0, 0, 16);
    host.setup_sq(1, 0, 300);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
    g_perf_monitor.log_axi = 1'b1;
    g_perf_monitor.log_tx = 1'b1;
    g_perf_monitor.log_rx = 1'b1;
    tb_log::info($sformatf("dout_answer_list_refill: Data Out segment %0d bytes", segment));
    for (int round = 0; round < 4; round++) answer_mid_segment(round % 2 == 1, segment, shortest[round], longest[round]);
    fill_every_tag(1, 8'h08);
    finish_tm();
  endtask

  task answer_mid_segment(bit by_abort, int unsigned segment, int unsigned shortest, int unsigned longest);
    localparam int unsigned Segments = 6;
    localparam int unsigned TakeMargin = 32;    // Response's last beat to the answer taken
    localparam int unsigned EntryMargin = 64;   // retire pick to the entry's AW
    localparam int CachedEntries = 8;
    localparam int unsigned DoutBufferBytes = 8192;
    localparam int slot = 0;
    string what = by_abort ? "Abort Task" : "CHECK CONDITION";
    tb_cmd victim;
    tb_cmd others[$];
    tb_dev_task victim_task;
    int unsigned first_packet = g_perf_monitor.tx_packets.size();
    int unsigned first_rx = g_perf_monitor.rx_packets.size();
    int unsigned in_segment = rng.range(0, 2);
    int unsigned land_beat = 4 + rng.range(8, by_abort ? segment / 32 : segment / 16);
    int streaming = -1;
    int unsigned earlier = 0;
    int unsigned later_segments = 0;
    int unsigned late_list = 0;
    int unsigned late_data = 0;
    int unsigned after_entry = 0;
    int unsigned list_reads = 0;
    int unsigned segment_end;
    int unsigned opened_end;
    int unsigned unsent_reads = 0;
    longint unsigned first_late = 0;
    int last_entry;
    longint unsigned landed;
    longint unsigned taken;
    longint unsigned answer_at = 0;
    longint unsigned ready;
    longint unsigned entry_at;
    int unsigned cycles = 0;
    tb_perf_monitor::packet_t held_segment;

    victim = short_entry_command(0, DirWrite, 8'h02, Segments * segment, shortest, longest, 64);
    victim.manual = 1'b1;
    victim.any_transfer = 1'b1;
    if (!by_abort) begin
      victim.plan = PlanCheck;
      victim.partial_bytes = 0;
    end
    others.push_back(host.read10(0, 8'h01, take_lba(4), 4, 40));
    others.push_back(host.write10(0, 8'h03, take_lba(4), 4, 40));
    others.push_back(short_entry_command(0, DirWrite, 8'h04, 8192, shortest, longest, 40));
    host.submit(victim);
    foreach (others[i]) host.submit(others[i]);
    wait_task(victim, victim_task);
    device.push(device.make_rtt(victim_task, 3 * segment));
    device.push(device.make_rtt(victim_task, 3 * segment));

    // Land while the chosen segment is on the link
    while (streaming < 0 && cycles < 400000) begin
      int count = 0;
      @(negedge vif.clk);
      cycles++;
      for (int i = int'(first_packet); i < g_perf_monitor.tx_packets.size(); i++) begin
        tb_perf_monitor::packet_t packet = g_perf_monitor.tx_packets[i];
        if (packet.kind != TypeDataOut || packet.tag != victim_task.tag) continue;
        count++;
        if (count == int'(in_segment) + 1 && packet.last_cycle == 0 && packet.beats >= land_beat) streaming = i;
      end
      if (count > int'(in_segment) + 1) break;
    end
    if (streaming < 0) begin
      tb_log::error($sformatf("%s round: segment %0d of %s never seen at beat %0d", what, in_segment, victim.describe(), land_beat));
      return;
    end

    if (by_abort) begin
      device.tm_policy[slot] = TmAnswerComplete;
      device.tm_named[slot] = victim;
      host.ring_slot_for(slot, TmFunctionAbortTask, victim);
      @(negedge vif.clk);
      landed = g_perf_monitor.cycle - longint'($floor(($realtime - host.slot_rung_at[slot]) / period));
      void'(model.expect_tm_for(slot, TmFunctionAbortTask, victim));
      taken = landed + WalkBound;
    end else begin
      device.push(device.make_answer(victim_task));
      while (!victim.answer_delivered) @(negedge vif.clk);
      repeat (2) @(negedge vif.clk);
      for (int i = int'(first_rx); i < g_perf_monitor.rx_packets.size(); i++)
        if (g_perf_monitor.rx_packets[i].kind == TypeResponse && g_perf_monitor.rx_packets[i].tag == victim_task.tag)
          answer_at = g_perf_monitor.rx_packets[i].last_cycle;
      landed = answer_at;
      taken = landed + TakeMargin;
    end
    wait_completed(victim, 400000);
    foreach (others[i]) wait_completed(others[i], 400000);
    if (by_abort) begin
      wait_tm_entries(50000);
      for (int i = int'(first_rx); i < g_perf_monitor.rx_packets.size(); i++)
        if (g_perf_monitor.rx_packets[i].kind == TypeTmResponse && g_perf_monitor.rx_packets[i].first_cycle > landed)
          answer_at = g_perf_monitor.rx_packets[i].last_cycle;
      tb_log::check(model.engine_answered(victim), $sformatf("%s was not aborted", victim.describe()));
      device.tm_named[slot] = null;
    end

    // The segment on the link at the landing finishes whole, and no later
    // segment of the tag starts.
    held_segment = g_perf_monitor.tx_packets[streaming];
    tb_log::check(held_segment.last_cycle > taken,
                  $sformatf("%s round: segment ended at cycle %0d, before the answer could be taken at %0d", what,
                            held_segment.last_cycle, taken));
    tb_log::check(held_segment.beats == 4 + segment / 8,
                  $sformatf("%s round: segment at the answer sent %0d beats, expected %0d", what, held_segment.beats, 4 + segment / 8));
    for (int i = int'(first_packet); i < g_perf_monitor.tx_packets.size(); i++) begin
      tb_perf_monitor::packet_t packet = g_perf_monitor.tx_packets[i];
      if (packet.kind != TypeDataOut || packet.tag != victim_task.tag) continue;
      if (i < streaming) earlier++;
      if (packet.first_cycle > held_segment.last_cycle) later_segments++;
    end
    tb_log::check(later_segments == 0, $sformatf("%s round: %0d Data Out segments of tag %0d after the segment at the answer",
                                                 what, later_segments, victim_task.tag));
    segment_end = (earlier + 1) * segment;

    // After the answer, reads may still fill the segment on the link and
    // whatever the Data Out buffer could already have reserved behind it.
    // Bytes past that, and list entries more than a cache depth past them,
    // belong to a segment opened after the answer.
    opened_end = segment_end + DoutBufferBytes;
    if (opened_end > Segments * segment) opened_end = Segments * segment;
    last_entry = entry_index(victim, opened_end - 1) + CachedEntries - 1;
    entry_at = entry_write_cycle(victim);
    tb_log::check(entry_at != 0, $sformatf("%s round: entry write of %s not found", what, victim.describe()));
    foreach (g_perf_monitor.ar_trace[i]) begin
      tb_perf_monitor::access_t access = g_perf_monitor.ar_trace[i];
      bit list = touches_list(victim, access);
      bit data = touches_data(victim, access);
      longint offset = transfer_offset(victim, access.address);
      if (!list && !data) continue;
      if (entry_at != 0 && access.cycle >= entry_at) after_entry++;
      if (access.cycle <= taken) continue;
      if (list) begin
        longint unsigned low = access_low(access) > victim.desc.scatter_address ? access_low(access) : victim.desc.scatter_address;
        list_reads++;
        if (int'((low - victim.desc.scatter_address) / 64'(ScatterEntryBytes)) > last_entry) late_list++;
      end
      if (data && offset >= longint'(opened_end)) late_data++;
      if (data && offset >= longint'(segment_end) && offset < longint'(opened_end)) unsent_reads++;
      if ((list || offset >= longint'(segment_end)) && first_late == 0) first_late = access.cycle;
    end
    tb_log::check(late_list == 0, $sformatf("%s round: %0d list reads past entry %0d after the answer", what, late_list, last_entry));
    tb_log::check(late_data == 0, $sformatf("%s round: %0d data reads past byte %0d after the answer", what, late_data, opened_end));
    tb_log::check(after_entry == 0, $sformatf("%s round: %0d reads of the list or data after the entry write", what, after_entry));

    // Retire within the pick bound once answered and drained
    ready = answer_at > held_segment.last_cycle ? answer_at : held_segment.last_cycle;
    foreach (g_perf_monitor.ar_trace[i])
      if ((touches_list(victim, g_perf_monitor.ar_trace[i]) || touches_data(victim, g_perf_monitor.ar_trace[i]))
          && g_perf_monitor.ar_trace[i].done_cycle > ready)
        ready = g_perf_monitor.ar_trace[i].done_cycle;
    foreach (g_perf_monitor.aw_trace[i])
      if (touches_response(victim, g_perf_monitor.aw_trace[i]) && g_perf_monitor.aw_trace[i].done_cycle > ready)
        ready = g_perf_monitor.aw_trace[i].done_cycle;
    tb_log::check(answer_at != 0 && entry_at > ready && entry_at - ready <= 2 * 256 + 1 + EntryMargin,
                  $sformatf("%s round: entry written at cycle %0d, answered at %0d and drained at %0d, bound %0d",
                            what, entry_at, answer_at, ready, 2 * 256 + 1 + EntryMargin));
    tb_log::info($sformatf("%s round: entries %0d to %0d bytes, segment %0d of tag %0d landed at beat %0d, after the answer (cycle %0d, segment end %0d) %0d list reads and %0d data reads of bytes %0d to %0d never sent from cycle %0d, entry %0d cycles after drain",
                           what, shortest, longest, earlier, victim_task.tag, land_beat, taken, held_segment.last_cycle, list_reads,
                           unsent_reads, segment_end, opened_end, first_late, entry_at - ready));
  endtask
