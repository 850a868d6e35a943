class tb_perf extends tb_tests;
  // TARGETS
  localparam real RxLowTarget = 5.0;         // percent of receive valid cycles
  localparam int unsigned LatencyMargin = 24; // cycles beyond the memory latency
  localparam real FillTarget = 90.0;         // percent of transmit cycles

  // TRAFFIC
  localparam int unsigned EntryBytes = 4096;
  localparam int unsigned CommandBlocks = 16; // 64 KiB
  localparam int unsigned ReadCount = 32;
  localparam int unsigned FillWrites = 16;
  localparam int unsigned LatencyWrites = 8;
  localparam int unsigned FillStartDelay = 3000;
  localparam int unsigned MemoryLatency = 150;

  tb_perf_monitor monitor;
  string order;
  bit background_on;
  int unsigned background_running;
  int unsigned background_commands;

  function new(virtual tb_ctl_if vif, longint unsigned seed);
    super.new(vif, seed);
    monitor = new();
    g_perf_monitor = monitor;
  endfunction

  virtual task run(string name);
    bit in_order = $test$plusargs("IN_ORDER");
    g_cfg.watchdog_cycles = 2_000_000;
    g_cfg.read_latency = MemoryLatency;
    g_cfg.write_latency = MemoryLatency;
    g_cfg.latency_jitter = 0;
    g_cfg.out_of_order = !in_order;
    g_cfg.interleave = !in_order;
    order = in_order ? "in" : "out";
    case (name)
      "perf_read_q1": perf_read(name, 1, 4);
      "perf_read_q32": perf_read(name, 32, 256);
      "perf_write_latency_q1": perf_write_latency(name, 1, 4, 1'b0);
      "perf_write_latency_q32": perf_write_latency(name, 32, 256, 1'b0);
      "perf_write_latency_busy": perf_write_latency(name, 32, 256, 1'b1);
      "perf_write_fill_q1": perf_write_fill(name, 1, 4);
      "perf_write_fill_q32": perf_write_fill(name, 32, 256);
      default: super.run(name);
    endcase
  endtask

  // SETUP
  // One CQ per SQ, no link backpressure, and a device that answers at once.
  task perf_setup(int unsigned queues, int unsigned tag_limit);
    check_reset_values();
    set_limits(tag_limit, 8192, 4);
    for (int q = 0; q < int'(queues); q++) begin
      host.setup_cq(q, 64, 1'b0);
      host.setup_sq(q, q, 64);
    end
    host.enable();
    host.start_service();
    g_cfg.tx_ready_percent = 100;
    g_cfg.rx_gap_percent = 0;
    device.din_segment = 32768;
    device.grant_sizes = '{24576, 32768, 8192};
    device.first_delay_min = 0;
    device.first_delay_max = 0;
    device.packet_gap_max = 0;
  endtask

  static function int spread(int unsigned index, int unsigned count, int unsigned queues);
    return int'((index * queues / count) % queues);
  endfunction

  // COMMANDS
  function tb_cmd perf_command(int sq, bit write);
    tb_cmd cmd;
    cmd = host.new_command(sq, write ? OpWrite10 : OpRead10, 8'(sq % 8), take_lba(CommandBlocks), CommandBlocks,
                           write ? DirWrite : DirRead, 0, 32);
    cmd.desc.expected_length = CommandBlocks * device.block_bytes;
    odd_scatter(cmd);
    return cmd;
  endfunction

  // Every entry is 4 KiB and starts at an odd address, so each one spans
  // two pages.
  function void odd_scatter(tb_cmd cmd);
    int unsigned count = (cmd.desc.expected_length + EntryBytes - 1) / EntryBytes;
    bit [7:0] bytes[$];
    for (int e = 0; e < int'(count); e++) begin
      longint unsigned address;
      tb_sg_entry entry;
      address = g_mem.allocate(64'(EntryBytes) + 64'd16, 16, 0) + 64'(2 * rng.range(0, 7) + 1);
      entry = new(address, EntryBytes);
      cmd.entries.push_back(entry);
    end
    cmd.desc.scatter_count = 16'(count);
    cmd.desc.scatter_address = g_mem.allocate(64'(count) * 64'(ScatterEntryBytes), 16, 0);
    foreach (cmd.entries[e]) begin
      cmd.entries[e].encode(bytes);
      g_mem.write_bytes(cmd.desc.scatter_address + 64'(e) * 64'(ScatterEntryBytes), bytes);
    end

    // Write source data in transfer order
    if (cmd.desc.direction == DirWrite) begin
      foreach (cmd.entries[e]) begin
        for (int unsigned i = 0; i < EntryBytes; i++) begin
          bit [7:0] value;
          value = rng.byte_value();
          g_mem.write8(cmd.entries[e].address + 64'(i), value);
          cmd.write_data.push_back(value);
        end
      end
    end
  endfunction

  task wait_completed(const ref tb_cmd cmds[$], input longint unsigned max_cycles);
    longint unsigned cycles = 0;
    foreach (cmds[i]) begin
      while (!cmds[i].completed && cycles < max_cycles) begin
        @(negedge vif.clk);
        cycles++;
      end
    end
  endtask

  // Commands without data on the queues that carry no writes
  task background(int unsigned queues);
    background_running++;
    while (background_on) begin
      int sq;
      tb_cmd cmd;
      sq = 2 * int'(rng.range(0, queues / 2 - 1)) + 1;
      if (rng.chance(50)) cmd = host.test_unit_ready(sq, 8'(sq % 8), 32);
      else cmd = host.verify10(sq, 8'(sq % 8), take_lba(8), 8, 32);
      host.submit(cmd);
      background_commands++;
      repeat (rng.range(10, 120)) @(negedge vif.clk);
    end
    background_running--;
  endtask

  // READS
  task perf_read(string name, int unsigned queues, int unsigned tag_limit);
    int unsigned in_flight = ReadCount < tag_limit ? ReadCount : tag_limit;
    real low;
    perf_setup(queues, tag_limit);
    monitor.clear();
    monitor.enabled = 1'b1;
    for (int i = 0; i < int'(ReadCount); i++) host.submit(perf_command(spread(i, ReadCount, queues), 1'b0));
    finish(1_500_000);
    monitor.enabled = 1'b0;

    low = monitor.rx_low_percent();
    $display("measure %s order=%s rx_ready_low_pct=%.2f target<=%.0f (%0d of %0d valid cycles, %0d reads, %0d in flight)",
             name, order, low, RxLowTarget, monitor.rx_low_cycles, monitor.rx_valid_cycles, ReadCount, device.most_live);
    tb_log::check(device.most_live == in_flight, $sformatf("%s: %0d reads in flight, expected %0d", name, device.most_live, in_flight));
    tb_log::check(monitor.rx_valid_cycles > 0, $sformatf("%s: no receive cycles measured", name));
    tb_log::check(low <= RxLowTarget, $sformatf("%s: link_rx_ready_o low on %.2f%% of valid cycles, target %.0f%%", name, low, RxLowTarget));
  endtask

  // WRITE LATENCY
  // The device sends each RTT once the previous grant's data has arrived.
  // Writes start about one write's length apart, so most grants meet an
  // idle transmit path and are measured while some overlap.
  task perf_write_latency(string name, int unsigned queues, int unsigned tag_limit, bit busy);
    int unsigned writes = LatencyWrites;
    int unsigned target;
    int unsigned worst;
    int unsigned engine;
    tb_cmd cmds[$];
    perf_setup(queues, tag_limit);
    device.grant_limit = 1;
    monitor.clear();
    monitor.enabled = 1'b1;
    if (busy) begin
      background_on = 1'b1;
      fork
        background(queues);
      join_none
      repeat (2000) @(negedge vif.clk);
    end

    for (int i = 0; i < int'(writes); i++) begin
      tb_cmd cmd;
      cmd = perf_command(queues == 1 ? 0 : 2 * spread(i, writes, queues / 2), 1'b1);
      cmds.push_back(cmd);
      host.submit(cmd);
      repeat (rng.range(7000, 12000)) @(negedge vif.clk);
    end
    wait_completed(cmds, 1_000_000);
    background_on = 1'b0;
    while (background_running > 0) @(negedge vif.clk);
    finish(1_000_000);
    monitor.enabled = 1'b0;

    // The memory model raises r_valid 150 cycles after the AR handshake, so
    // the engine takes the first beat one edge later. The target counts the
    // latency seen at the AXI port.
    worst = monitor.worst_latency();
    target = monitor.memory_latency + LatencyMargin;
    $display("measure %s order=%s first_dout_latency_max=%0d target<=%0d (memory latency %0d at the AXI port, min %0d, mean %.1f over %0d idle RTTs, %0d RTTs met other Data Out%s)",
             name, order, worst, target, monitor.memory_latency, monitor.best_latency(), monitor.mean_latency(),
             monitor.latencies.size(), monitor.busy_samples, busy ? $sformatf(", %0d background commands", background_commands) : "");

    // Engine part alone: RTT to the AR of the read holding the grant's first
    // byte, plus that read's first R beat to the Data Out header. In-order
    // returns put earlier reads into the memory part, not this one.
    engine = monitor.worst_engine_latency();
    $display("measure %s order=%s engine_part_max=%0d target<=%0d (RTT to Data Out read AR at most %0d, first R beat to header at most %0d, %0d of %0d idle RTTs matched)",
             name, order, engine, LatencyMargin, tb_perf_monitor::most(monitor.ar_delays), tb_perf_monitor::most(monitor.header_delays),
             monitor.engine_latencies.size(), monitor.latencies.size());

    // The target follows the latency measured at the port, which must be
    // the model's setting plus the one edge, or the target would drift.
    tb_log::check(monitor.memory_latency >= MemoryLatency && monitor.memory_latency <= MemoryLatency + 1,
                  $sformatf("%s: memory latency %0d at the AXI port, the model is set to %0d", name, monitor.memory_latency, MemoryLatency));
    tb_log::check(monitor.latencies.size() >= writes, $sformatf("%s: %0d RTTs arrived with the transmit path idle, expected at least one per write (%0d)",
                                                              name, monitor.latencies.size(), writes));
    tb_log::check(monitor.latencies.size() + monitor.busy_samples == device.rtt_packets,
                  $sformatf("%s: %0d idle and %0d busy RTTs matched to their first Data Out, the device sent %0d", name,
                            monitor.latencies.size(), monitor.busy_samples, device.rtt_packets));
    tb_log::check(monitor.grants.size() == 0, $sformatf("%s: %0d RTTs never saw their first Data Out", name, monitor.grants.size()));
    tb_log::check(worst <= target, $sformatf("%s: first Data Out %0d cycles after the RTT, target %0d", name, worst, target));
    tb_log::check(monitor.engine_latencies.size() == monitor.latencies.size(),
                  $sformatf("%s: %0d of %0d idle RTTs matched to their Data Out read", name, monitor.engine_latencies.size(), monitor.latencies.size()));
    tb_log::check(engine <= LatencyMargin, $sformatf("%s: engine part of the first Data Out latency %0d cycles, target %0d", name, engine, LatencyMargin));
  endtask

  // Beats of every Data Out UPIU of one write, from the device's grant sizes
  // and DOUT_SEG
  function longint unsigned dout_beats_per_write(int unsigned bytes);
    longint unsigned beats = 0;
    int unsigned granted = 0;
    for (int g = 0; granted < bytes; g++) begin
      int unsigned grant = device.grant_sizes[g % device.grant_sizes.size()];
      if (grant > bytes - granted) grant = bytes - granted;
      for (int unsigned offset = 0; offset < grant; offset += device.dout_segment) begin
        int unsigned length = grant - offset < device.dout_segment ? grant - offset : device.dout_segment;
        beats += 4 + (length + 7) / 8;
      end
      granted += grant;
    end
    return beats;
  endfunction

  // WRITE FILL
  task perf_write_fill(string name, int unsigned queues, int unsigned tag_limit);
    int unsigned in_flight = FillWrites < tag_limit ? FillWrites : tag_limit;
    real fill;
    perf_setup(queues, tag_limit);
    monitor.clear();
    monitor.enabled = 1'b1;

    // The first grants wait until every write that fits is live, because a
    // Command UPIU queued behind Data Out would otherwise reach the device
    // after the earliest writes have ended.
    device.first_delay_min = FillStartDelay;
    device.first_delay_max = FillStartDelay;
    for (int i = 0; i < int'(FillWrites); i++) host.submit(perf_command(spread(i, FillWrites, queues), 1'b1));
    while (device.commands_seen < in_flight) @(negedge vif.clk);
    device.first_delay_min = 0;
    device.first_delay_max = 0;
    finish(1_500_000);
    monitor.enabled = 1'b0;

    fill = monitor.dout_fill_percent();
    $display("measure %s order=%s dout_fill_pct=%.2f target>=%.0f (%0d Data Out beats in %0d cycles, %0d writes, %0d in flight)",
             name, order, fill, FillTarget, monitor.dout_beats, monitor.dout_last - monitor.dout_first + 1,
             FillWrites, device.most_live);
    tb_log::check(device.most_live == in_flight, $sformatf("%s: %0d writes in flight, expected %0d", name, device.most_live, in_flight));
    tb_log::check(monitor.dout_beats == FillWrites * dout_beats_per_write(CommandBlocks * device.block_bytes),
                  $sformatf("%s: %0d Data Out beats counted, the writes need %0d", name, monitor.dout_beats,
                            FillWrites * dout_beats_per_write(CommandBlocks * device.block_bytes)));
    tb_log::check(fill >= FillTarget, $sformatf("%s: Data Out filled %.2f%% of transmit cycles, target %.0f%%", name, fill, FillTarget));
  endtask
endclass
