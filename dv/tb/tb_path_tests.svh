  task run_path(string name, output bit found);
    found = 1'b1;
    case (name)
      "din_cut_short": din_cut_short();
      "query_read_write": query_read_write();
      "xfer_32mib": xfer_32mib();
      "counter_carry": counter_carry();
      "answer_too_long": answer_too_long();
      "alloc_reuse_fast": alloc_reuse_fast();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  // Entries of the given lengths at odd addresses, with source data for a write
  function void small_scatter(tb_cmd cmd, int unsigned lengths[$]);
    foreach (lengths[e]) begin
      tb_sg_entry entry = new(g_mem.allocate(64'(lengths[e]) + 64'd1, 2, 0) + 64'd1, lengths[e]);
      cmd.entries.push_back(entry);
      if (cmd.desc.direction == DirWrite) begin
        for (int unsigned i = 0; i < lengths[e]; i++) begin
          bit [7:0] value = rng.byte_value();
          g_mem.write8(entry.address + 64'(i), value);
          cmd.write_data.push_back(value);
        end
      end
    end
    write_scatter(cmd);
  endfunction

  function void write_scatter(tb_cmd cmd);
    bit [7:0] bytes[$];
    cmd.desc.scatter_count = 16'(cmd.entries.size());
    cmd.desc.scatter_address = g_mem.allocate(64'(cmd.entries.size()) * 64'(ScatterEntryBytes), 16, 0);
    foreach (cmd.entries[e]) begin
      cmd.entries[e].encode(bytes);
      g_mem.write_bytes(cmd.desc.scatter_address + 64'(e) * 64'(ScatterEntryBytes), bytes);
    end
  endfunction

  function tb_perf_monitor watch_ports();
    tb_perf_monitor monitor = new();
    monitor.enabled = 1'b1;
    g_perf_monitor = monitor;
    return monitor;
  endfunction

  // DATA IN CUT SHORT
  // The cut packet declares 32 KiB and ends after its first data beat while
  // a second read streams. Stalls are counted as receive valid cycles with
  // ready low, from the last beat of the cut packet to the last beat of the
  // Data In behind it, and may not exceed the 16 W beats of one 256-byte
  // AXI burst.
  task din_cut_short();
    localparam int unsigned CutBytes = 8;
    localparam int unsigned DeclaredBytes = 32768;
    localparam int unsigned BurstBeats = 16;
    tb_perf_monitor monitor;
    tb_cmd cut;
    tb_cmd other;
    tb_dev_task cut_task;
    tb_dev_task other_task;
    tb_upiu packet;
    longint unsigned cut_end = 0;
    longint unsigned next_end = 0;
    int unsigned stalls;

    monitor = watch_ports();
    monitor.log_rx = 1'b1;
    directed_setup();
    cut = host.read10(0, 8'h00, take_lba(16), 16, 48);
    cut.manual = 1'b1;
    cut.expected_error = 8'h15;
    other = host.read10(0, 8'h01, take_lba(32), 32, 48);
    other.manual = 1'b1;
    host.submit(cut);
    host.submit(other);
    wait_task(cut, cut_task);
    wait_task(other, other_task);

    // Host bytes past the cut keep their old values.
    device.push(device.make_data_in(other_task, 16384));
    packet = device.make_data_in(cut_task, DeclaredBytes);
    packet.bytes = packet.bytes[0:HeaderBytes+CutBytes-1];
    for (int unsigned i = CutBytes; i < DeclaredBytes; i++) cut.read_data[i] = tb_mem::background(cut.address_of(i));
    device.push(packet);
    device.push(device.make_data_in(other_task, 32768));
    device.push(device.make_data_in(other_task, 32768));
    device.push(device.make_data_in(cut_task, 65536 - cut_task.sent));
    device.push(device.make_data_in(other_task, 131072 - other_task.sent));
    device.push(device.make_answer(other_task));
    device.push(device.make_answer(cut_task));
    wait_delivered();
    expect_log(8'h15, cut_task.tag, 1, 1, "a Data In cut short");
    finish(200000);
    expect_log_empty("a Data In cut short");

    foreach (monitor.rx_packets[i]) begin
      if (monitor.rx_packets[i].kind == TypeDataIn && monitor.rx_packets[i].tag == cut_task.tag && cut_end == 0) begin
        cut_end = monitor.rx_packets[i].last_cycle;
        if (i + 1 < monitor.rx_packets.size()) next_end = monitor.rx_packets[i + 1].last_cycle;
      end
    end
    tb_log::check(cut_end != 0 && next_end != 0, "din_cut_short: the cut packet or the one behind it was not seen");
    stalls = monitor.stalls_between(cut_end, next_end);
    $display("measure din_cut_short rx_ready_low_cycles=%0d limit<=%0d (from the cut packet's last beat to the next packet's, %0d in the whole test)",
             stalls, BurstBeats, monitor.rx_stalls.size());
    tb_log::check(stalls <= BurstBeats, $sformatf("din_cut_short: receive held for %0d cycles after the cut packet, limit %0d",
                                                   stalls, BurstBeats));
    g_perf_monitor = null;
  endtask

  // QUERY AND NOP OUT
  task query_read_write();
    tb_perf_monitor monitor;
    tb_cmd queries[$];
    tb_cmd nop;
    int unsigned answer_lengths[$] = '{40, 100, 0};
    int unsigned cycles = 0;

    monitor = watch_ports();
    monitor.take_queries = 1'b1;
    directed_setup();

    // Two reads, the second with a response buffer shorter than its answer,
    // and one write of 200 bytes from two entries
    for (int i = 0; i < 3; i++) begin
      bit write = i == 2;
      tb_cmd cmd = host.new_command(0, 8'h00, 8'(8'h10 + i), 0, 0, write ? DirWrite : DirNone, 0, i == 1 ? 40 : 96);
      cmd.desc.kind = 2'd1;
      cmd.desc.query_function = write ? 8'h81 : 8'h01;
      cmd.manual = 1'b1;
      if (write) begin
        cmd.desc.expected_length = 200;
        small_scatter(cmd, '{77, 123});
      end
      queries.push_back(cmd);
      host.submit(cmd);
    end
    nop = host.nop_out(0, 8'h03, 48);
    host.submit(nop);

    while (monitor.query_requests.size() < queries.size() && cycles < 20000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(monitor.query_requests.size() == queries.size(),
                  $sformatf("%0d Query Requests sent for %0d Query descriptors", monitor.query_requests.size(), queries.size()));

    foreach (monitor.query_requests[r]) begin
      tb_upiu request = monitor.query_requests[r];
      int serial = int'(request.get32(28));
      int index = -1;
      tb_cmd cmd;
      tb_upiu answer;
      bit [7:0] payload[$];
      foreach (queries[q]) if (queries[q].serial == serial) index = q;
      if (index < 0) begin
        tb_log::error($sformatf("Query Request with unknown serial %0d: %s", serial, request.describe()));
        continue;
      end
      cmd = queries[index];
      cmd.times_sent++;
      tb_log::check(cmd.times_sent == 1, $sformatf("%s sent %0d times", cmd.describe(), cmd.times_sent));
      tb_log::check(request.flags() == (cmd.desc.direction == DirWrite ? 8'h02 : 8'h01),
                    $sformatf("Query Request flags 0x%02x for %s", request.flags(), cmd.describe()));
      tb_log::check(request.lun() == 8'h00 && request.zero_bytes(5, 7),
                    $sformatf("Query Request LUN or bytes 5 to 7 not zero: %s", request.describe()));
      tb_log::check(request.function_code() == cmd.desc.query_function,
                    $sformatf("Query Request function 0x%02x, expected 0x%02x", request.function_code(), cmd.desc.query_function));
      tb_log::check(request.word1() == cmd.desc.expected_length,
                    $sformatf("Query Request word 1 is %0d, expected length %0d", request.word1(), cmd.desc.expected_length));
      for (int i = 0; i < 16; i++)
        tb_log::check(request.get8(16 + i) == cmd.desc.opaque[i],
                      $sformatf("Query Request byte %0d is 0x%02x, expected 0x%02x", 16 + i, request.get8(16 + i), cmd.desc.opaque[i]));

      // A write carries the scatter list's bytes in order, a read no data.
      tb_log::check(request.segment_length() == cmd.desc.expected_length && request.data_bytes() == cmd.desc.expected_length,
                    $sformatf("Query Request declares %0d and carries %0d data bytes, expected %0d for %s",
                              request.segment_length(), request.data_bytes(), cmd.desc.expected_length, cmd.describe()));
      for (int unsigned i = 0; i < cmd.write_data.size() && i < request.data_bytes(); i++) begin
        if (request.data(int'(i)) != cmd.write_data[i]) begin
          tb_log::error($sformatf("Query Request data byte %0d is 0x%02x, expected 0x%02x", i, request.data(int'(i)), cmd.write_data[i]));
          break;
        end
      end

      answer = tb_upiu::make(TypeQueryResponse, 8'h00, 8'h00, request.tag());
      answer.bytes[4] = request.function_code();
      answer.set_response(index == 2 ? 8'h05 : 8'h00);
      for (int i = 16; i < 32; i++) answer.bytes[i] = 8'(i * 3 + index);
      for (int unsigned i = 0; i < answer_lengths[index]; i++) payload.push_back(8'(i ^ 8'h5A));
      if (payload.size() > 0) answer.set_data(payload);
      cmd.answer = answer;
      device.push(answer);
    end
    finish(100000);
    expect_log_empty("Query and NOP OUT traffic");
    g_perf_monitor = null;
  endtask

  // 32 MIB EACH WAY
  // Data is checked as it lands or leaves instead of being stored, because
  // host memory and the device model keep one map entry per byte.
  function void stream_scatter(tb_cmd cmd, int unsigned bytes);
    int unsigned left = bytes;
    cmd.desc.expected_length = bytes;
    while (left > 0) begin
      int unsigned length = rng.chance(20) ? 4096 * rng.range(1, 32) : rng.range(1, 131071);
      tb_sg_entry entry;
      if (length > left) length = left;
      left -= length;
      entry = new(g_mem.allocate(64'(length) + 64'd16, 16, 0) + 64'(2 * rng.range(0, 7) + 1), length);
      cmd.entries.push_back(entry);
      if (cmd.desc.direction == DirWrite)
        for (int unsigned i = 0; i < length; i++) cmd.write_data.push_back(tb_mem::background(entry.address + 64'(i)));
    end
    write_scatter(cmd);
  endfunction

  task xfer_32mib();
    localparam int unsigned Bytes = 32 * 1024 * 1024;
    localparam int unsigned Blocks = Bytes / 4096;
    tb_perf_monitor monitor;
    tb_cmd read_cmd;
    tb_cmd write_cmd;

    if (!$test$plusargs("WATCHDOG")) g_cfg.watchdog_cycles = 30_000_000;
    monitor = watch_ports();
    directed_setup();
    device.grant_sizes = '{65536, 24576, 131072, 8192};
    device.first_delay_max = 20;

    read_cmd = host.new_command(0, OpRead10, 8'h00, take_lba(Blocks), Blocks, DirRead, 0, 64);
    stream_scatter(read_cmd, Bytes);
    read_cmd.skip_read_image = 1'b1;
    monitor.watch_read(read_cmd);
    write_cmd = host.new_command(0, OpWrite10, 8'h01, take_lba(Blocks), Blocks, DirWrite, 0, 64);
    stream_scatter(write_cmd, Bytes);
    monitor.stream_write = write_cmd;
    monitor.stream_segment = device.dout_segment;
    host.submit(read_cmd);
    host.submit(write_cmd);
    finish(25_000_000);

    $display("measure xfer_32mib read_bytes=%0d write_bytes=%0d (%0d and %0d scatter entries, %0d Data In, %0d RTT, %0d Data Out, %0d read bytes written twice, %0d cycles)",
             monitor.stream_bytes, write_cmd.data_out_bytes, read_cmd.entries.size(), write_cmd.entries.size(),
             device.data_in_packets, device.rtt_packets, monitor.stream_write_packets, monitor.stream_rewrites, monitor.cycle);
    tb_log::check(monitor.stream_bytes == 64'(Bytes) && monitor.stream_mismatches == 0,
                  $sformatf("xfer_32mib: %0d of %0d read bytes landed, %0d wrong", monitor.stream_bytes, Bytes, monitor.stream_mismatches));
    tb_log::check(write_cmd.data_out_bytes == Bytes, $sformatf("xfer_32mib: %0d of %0d write bytes sent", write_cmd.data_out_bytes, Bytes));
    g_perf_monitor = null;
  endtask

  // COUNTERS PAST TWO CARRIES
  // 700 late packets and 700 logged errors take each counter past 256 and
  // 512. Only the first 16 errors fit the log, and they pop oldest first.
  task counter_carry();
    localparam int unsigned Events = 700;
    localparam int unsigned LogDepth = 16;
    bit [31:0] value;

    directed_setup();
    for (int unsigned i = 0; i < Events; i++) begin
      device.push(tb_device::stray(TypeResponse, 8'h00, 8'(200 + i % 50), 0, 0));
      device.push(tb_upiu::make(8'h15, 8'h00, 8'h00, 8'(i)));
      if (i % 64 == 63) wait_delivered();
    end
    wait_delivered();
    expected_late += Events;
    expected_log_errors += Events - LogDepth;
    regs.expect_read(RegErrLost, Events - LogDepth, 32'hFFFF_FFFF, "ERR_LOST");
    for (int unsigned i = 0; i < LogDepth; i++) expect_log(8'h17, int'(i), 0, 1, "an unknown transaction type");
    expect_log_empty("the unknown transaction types");

    host.submit(host.test_unit_ready(0, 8'h00, 16));
    finish(100000);
  endtask

  // ANSWER WITH AN OVERSIZED DATA SEGMENT
  // A Response declaring 64 KiB of data is malformed, so it is dropped and
  // leaves 0x15 on its command, which the next Response then completes.
  task answer_too_long();
    tb_cmd cmd;
    tb_dev_task cmd_task;
    tb_upiu packet;
    bit [7:0] payload[$];

    directed_setup();
    cmd = host.test_unit_ready(0, 8'h00, 48);
    cmd.manual = 1'b1;
    cmd.expected_error = 8'h15;
    host.submit(cmd);
    wait_task(cmd, cmd_task);

    packet = tb_upiu::make(TypeResponse, 8'h00, cmd_task.lun, cmd_task.tag);
    for (int i = 0; i < 65536; i++) payload.push_back(8'(i));
    packet.set_data(payload);
    device.push(packet);
    wait_delivered();
    expect_log(8'h15, cmd_task.tag, 1, 1, "a Response with a 64 KiB data segment");
    repeat (200) @(negedge vif.clk);
    tb_log::check(!cmd.completed, "a malformed Response completed its command");

    device.push(device.make_answer(cmd_task));
    finish(100000);
    expect_log_empty("an oversized answer");
  endtask

  // TAGS REUSED AT ONCE
  // The device answers every command as early as its model allows, and the
  // memory answers within a few cycles, so each tag retires and the next
  // descriptor takes a tag in the fewest cycles the engine permits.
  task alloc_reuse_fast();
    localparam int unsigned PerLimit = 120;
    localparam int unsigned SenseBytes = 20;
    int unsigned limits[$] = '{1, 2, 4};
    tb_perf_monitor monitor;
    tb_cmd cmds[$];
    bit seen_tag[int];

    monitor = watch_ports();
    monitor.log_tx = 1'b1;
    monitor.log_rx = 1'b1;
    check_reset_values();
    host.setup_cq(0, 64, 1'b0);
    host.setup_sq(0, 0, 64);
    host.poll_max = 2;
    host.max_entry_bytes = 1200;
    device.first_delay_min = 0;
    device.first_delay_max = 0;
    device.packet_gap_max = 0;
    device.din_segment = 1024;
    device.grant_sizes = '{1536, 512, 2048};
    host.start_service();

    foreach (limits[phase]) begin
      int unsigned reads = 0;
      int unsigned writes = 0;
      int unsigned empty = 0;
      int unsigned checks = 0;
      int unsigned latency = rng.range(1, 6);
      int unsigned shortest_gap;
      int unsigned gaps;
      int unsigned reused;

      // TAG_LIMIT takes a write only while the engine is disabled and idle.
      if (phase > 0) regs.write(RegCtrl, 32'h0);
      set_limits(limits[phase], 512, 4);
      g_cfg.read_latency = latency;
      g_cfg.write_latency = latency;
      device.most_live = 0;
      monitor.tx_packets.delete();
      monitor.rx_packets.delete();
      host.enable();

      for (int i = 0; i < int'(PerLimit); i++) begin
        tb_cmd cmd;
        int unsigned pick = i < 4 ? i : rng.range(0, 3);
        int unsigned response_length = rng.chance(75) ? rng.range(1, HeaderBytes + SenseBytes + 8) : 0;
        bit [7:0] lun = 8'(rng.range(0, 3));
        case (pick)
          0: begin
            cmd = host.new_command(0, OpRead10, lun, take_lba(1), 1, DirRead, rng.chance(50) ? 4096 : rng.range(1, 4096),
                                   response_length);
            reads++;
          end
          1: begin
            cmd = host.new_command(0, OpWrite10, lun, take_lba(1), 1, DirWrite, rng.chance(50) ? 4096 : rng.range(1, 4096),
                                   response_length);
            writes++;
          end
          2: begin
            cmd = rng.chance(50) ? host.test_unit_ready(0, lun, response_length) : host.verify10(0, lun, take_lba(2), 2, response_length);
            empty++;
          end
          default: begin
            // CHECK CONDITION with sense data, after part of the data or none
            bit write = rng.chance(50);
            cmd = host.new_command(0, write ? OpWrite10 : OpRead10, lun, take_lba(1), 1, write ? DirWrite : DirRead, 4096,
                                   HeaderBytes + SenseBytes);
            cmd.plan = PlanCheck;
            cmd.partial_bytes = rng.chance(50) ? 0 : rng.range(1, 4096);
            checks++;
          end
        endcase
        cmds.push_back(cmd);
        host.submit(cmd, rng.chance(30) || i == int'(PerLimit) - 1);
      end
      finish(1_000_000);

      // Answer to the next request UPIU, and tags seen again
      shortest_gap = 0;
      gaps = 0;
      reused = 0;
      begin
        longint unsigned last_answer = 0;
        int unsigned answer_index = 0;
        foreach (monitor.tx_packets[i]) begin
          tb_perf_monitor::packet_t packet = monitor.tx_packets[i];
          if (packet.kind != TypeCommand) continue;
          while (answer_index < monitor.rx_packets.size() && monitor.rx_packets[answer_index].last_cycle < packet.first_cycle) begin
            if (monitor.rx_packets[answer_index].kind inside {TypeResponse, TypeReject})
              last_answer = monitor.rx_packets[answer_index].last_cycle;
            answer_index++;
          end
          if (limits[phase] == 1 && last_answer != 0) begin
            int unsigned gap = int'(packet.first_cycle - last_answer);
            if (gaps == 0 || gap < shortest_gap) shortest_gap = gap;
            gaps++;
          end
          if (seen_tag.exists(int'(packet.tag))) reused++;
          seen_tag[int'(packet.tag)] = 1'b1;
        end
      end

      $display("measure alloc_reuse_fast tag_limit=%0d most_live=%0d commands=%0d (%0d reads, %0d writes, %0d without data, %0d CHECK CONDITION), memory latency %0d, %0d Commands on a tag used before%s",
               limits[phase], device.most_live, PerLimit, reads, writes, empty, checks, latency, reused,
               gaps > 0 ? $sformatf(", shortest answer to next Command %0d cycles over %0d", shortest_gap, gaps) : "");
      tb_log::check(device.most_live == limits[phase],
                    $sformatf("alloc_reuse_fast: %0d tags live at once with TAG_LIMIT %0d", device.most_live, limits[phase]));
    end

    // Every answer and the sense data of each CHECK CONDITION
    foreach (cmds[i]) begin
      tb_log::check(cmds[i].completed, $sformatf("alloc_reuse_fast: %s never completed", cmds[i].describe()));
      if (cmds[i].plan == PlanCheck)
        tb_log::check(cmds[i].answer != null && cmds[i].answer.status() == ScsiCheckCondition
                      && cmds[i].answer.segment_length() == SenseBytes,
                      $sformatf("alloc_reuse_fast: %s was not answered with CHECK CONDITION and sense data", cmds[i].describe()));
    end
    g_cfg.read_latency = 150;
    g_cfg.write_latency = 150;
    g_perf_monitor = null;
  endtask
