  task run_cover(string name, output bit found);
    found = 1'b1;
    case (name)
      "axi_reads_full": axi_reads_full();
      "queue_depths": queue_depths();
      "sq_weights": sq_weights();
      "sq_weight_rewrite": sq_weight_rewrite();
      "coalesce_count_255": coalesce_count_255();
      "grant_table_full": grant_table_full();
      "rx_check_errors": rx_check_errors();
      "list_entry_errors": list_entry_errors();
      "one_byte_entries": one_byte_entries();
      default: found = 1'b0;
    endcase
  endtask

  // SIXTEEN READS OUTSTANDING
  // Every read takes 1,000 cycles. The Data Out reads of four writes keep
  // their share of the read IDs busy, while a stream of small reads on six
  // other queues keeps descriptor and list reads waiting for the rest.
  // Memory ar_ready stays high, so an AR offered with 16 reads open would be
  // taken at once. A held seventeenth read therefore shows at the port as an
  // AR that follows within a few cycles of the last beat that leaves 15 open.
  task axi_reads_full();
    localparam int unsigned Latency = 1000;
    localparam int unsigned ReadLimit = 16;
    localparam int unsigned ReadQueues = 6;
    localparam int unsigned ReadsPerQueue = 40;
    localparam int unsigned WriteBlocks = 4;
    localparam int unsigned ReadBytes = 512;
    bit in_order = $test$plusargs("IN_ORDER");
    tb_perf_monitor monitor;
    tb_cmd writes[$];
    tb_cmd reads[$];
    int unsigned data_reads = 0;
    int unsigned queue_reads = 0;
    int unsigned other_reads = 0;
    int unsigned most_data = 0;
    int unsigned most_other = 0;

    monitor = watch_ports();
    g_cfg.read_latency = Latency;
    g_cfg.out_of_order = !in_order;
    g_cfg.interleave = !in_order;
    check_reset_values();
    set_limits(256, 8192, 4);
    host.setup_cq(0, 128, 1'b0);
    for (int q = 0; q <= int'(ReadQueues); q++) host.setup_sq(q, 0, 32);
    host.enable();
    host.start_service();
    device.grant_sizes = '{16384};
    device.first_delay_max = 40;

    for (int i = 0; i < 4; i++) begin
      tb_cmd cmd = host.write10(0, 8'h00, take_lba(WriteBlocks), WriteBlocks, 32);
      writes.push_back(cmd);
      host.submit(cmd);
    end

    // Reads of 512 bytes through a few list entries each
    host.max_entry_bytes = 128;
    submitters = ReadQueues;
    for (int q = 1; q <= int'(ReadQueues); q++) begin
      automatic int sq = q;
      fork
        begin
          repeat (1500 + 50 * sq) @(negedge vif.clk);
          for (int i = 0; i < int'(ReadsPerQueue) && monitor.cycles_at_read_limit < 2000; i++) begin
            tb_cmd cmd = host.new_command(sq, OpRead10, 8'(sq), take_lba(1), 1, DirRead, ReadBytes, 0);
            reads.push_back(cmd);
            host.submit(cmd);
            repeat (rng.range(150, 400)) @(negedge vif.clk);
          end
          submitters--;
        end
      join_none
    end

    // Open reads by kind, sampled every few cycles while the reads are posted
    while (submitters > 0) begin
      int unsigned data_open = 0;
      int unsigned other_open = 0;
      repeat (4) @(negedge vif.clk);
      foreach (monitor.open_read_address[id])
        for (int i = 0; i < monitor.open_read_address[id].size(); i++) begin
          if (writes_hold(writes, monitor.open_read_address[id][i])) data_open++;
          else other_open++;
        end
      if (data_open > most_data) most_data = data_open;
      if (other_open > most_other) most_other = other_open;
    end
    host.max_entry_bytes = 65536;
    finish(600000);

    // What the reads were when the most were first open
    foreach (monitor.limit_snapshot[i]) begin
      longint unsigned address = monitor.limit_snapshot[i];
      bit is_queue = 1'b0;
      for (int q = 0; q <= int'(ReadQueues); q++)
        if (address >= host.sq_base[q] && address < host.sq_base[q] + 64'(host.sq_size[q]) * 64'(DescBytes)) is_queue = 1'b1;
      if (writes_hold(writes, address)) data_reads++;
      else if (is_queue) queue_reads++;
      else other_reads++;
    end
    $display("measure axi_reads_full order=%s most_reads_open=%0d limit=%0d (%0d Data Out, %0d descriptor and %0d list reads when first reached, at most %0d Data Out and %0d other reads open at once, %0d cycles at the limit, AR offered in %0d of them, %0d ARs within %0d cycles of a read leaving the limit, shortest %0d)",
             in_order ? "in" : "out", monitor.most_reads_open, ReadLimit, data_reads, queue_reads, other_reads, most_data, most_other,
             monitor.cycles_at_read_limit, monitor.ar_offered_at_limit, monitor.refills_at_limit, tb_perf_monitor::RefillWindow,
             monitor.shortest_refill);
    $display("measure axi_reads_full order=%s bursts=%0d ar_beats=%0d r_beats=%0d burst_errors=%0d",
             in_order ? "in" : "out", monitor.bursts_completed, monitor.ar_beats, monitor.r_beats, monitor.burst_errors);

    // Sixteen open, a seventeenth held and never taken
    tb_log::check(monitor.most_reads_open == ReadLimit,
                  $sformatf("axi_reads_full: at most %0d reads outstanding, expected %0d", monitor.most_reads_open, ReadLimit));
    tb_log::check(monitor.ar_past_limit == 0,
                  $sformatf("axi_reads_full: %0d reads accepted with %0d already outstanding", monitor.ar_past_limit, ReadLimit));
    tb_log::check(monitor.cycles_at_read_limit > 0 && monitor.refills_at_limit > 0,
                  $sformatf("axi_reads_full: %0d cycles with %0d reads open and %0d ARs within %0d cycles of a read leaving the limit, expected some of each",
                            monitor.cycles_at_read_limit, ReadLimit, monitor.refills_at_limit, tb_perf_monitor::RefillWindow));

    // Every read complete, in order per ID
    tb_log::check(monitor.burst_errors == 0,
                  $sformatf("axi_reads_full: %0d R beat errors, first: %s", monitor.burst_errors, monitor.first_burst_error));
    tb_log::check(monitor.reads_still_open() == 0 && monitor.r_beats == monitor.ar_beats && monitor.bursts_completed > 0,
                  $sformatf("axi_reads_full: %0d reads still open, %0d R beats for %0d AR beats",
                            monitor.reads_still_open(), monitor.r_beats, monitor.ar_beats));

    // Nothing lost
    foreach (writes[i])
      tb_log::check(writes[i].completed && writes[i].data_out_bytes == WriteBlocks * device.block_bytes,
                    $sformatf("axi_reads_full: %s sent %0d Data Out bytes, expected %0d", writes[i].describe(),
                              writes[i].data_out_bytes, WriteBlocks * device.block_bytes));
    foreach (reads[i])
      tb_log::check(reads[i].completed && reads[i].read_data.size() == ReadBytes && model.check_image(reads[i]),
                    $sformatf("axi_reads_full: %s completed %0d with %0d Data In bytes, expected %0d", reads[i].describe(),
                              reads[i].completed, reads[i].read_data.size(), ReadBytes));
    tb_log::check(reads.size() > 0 && model.completions == host.submitted,
                  $sformatf("axi_reads_full: %0d completions for %0d commands, %0d of them reads", model.completions, host.submitted,
                            reads.size()));
    g_cfg.read_latency = 150;
    g_cfg.out_of_order = 1'b1;
    g_cfg.interleave = 1'b1;
    g_perf_monitor = null;
  endtask

  // True when a read at this address fetches write data of one of the commands
  static function bit writes_hold(const ref tb_cmd writes[$], input longint unsigned address);
    foreach (writes[w])
      foreach (writes[w].entries[e])
        if (address + 64'd16 > writes[w].entries[e].address
            && address < writes[w].entries[e].address + 64'(writes[w].entries[e].length))
          return 1'b1;
    return 1'b0;
  endfunction

  // QUEUES OF 2 AND 4,096 ENTRIES
  // Each ring wraps at least once, so the phase bit of each CQ flips.
  task queue_depths();
    localparam int unsigned SmallCount = 7;
    localparam int unsigned LargeCount = 4100;
    check_reset_values();
    host.setup_cq(0, 2, 1'b0);
    host.setup_sq(0, 0, 2);
    host.setup_cq(1, 4096, 1'b0);
    host.setup_sq(1, 1, 4096);
    regs.expect_read(tb_host::sq_reg(1, QSize), 32'd4096, 32'h1FFF, "SQ1_SIZE");
    regs.expect_read(tb_host::cq_reg(0, QSize), 32'd2, 32'h1FFF, "CQ0_SIZE");
    host.enable();
    host.start_service();

    fork
      for (int i = 0; i < int'(SmallCount); i++) host.submit(host.test_unit_ready(0, 8'h00, 16));
      for (int i = 0; i < int'(LargeCount); i++)
        host.submit(host.test_unit_ready(1, 8'h01, 0), i % 64 == 63 || i == int'(LargeCount) - 1);
    join
    finish(2_000_000);
    tb_log::check(host.cq_entries[0] == SmallCount && host.cq_entries[1] == LargeCount,
                  $sformatf("CQ 0 took %0d and CQ 1 %0d entries, expected %0d and %0d", host.cq_entries[0], host.cq_entries[1],
                            SmallCount, LargeCount));
    tb_log::check(host.cq_phase[0] == 1'b0 && host.cq_phase[1] == 1'b0,
                  $sformatf("CQ phases %0d and %0d after %0d and %0d entries", host.cq_phase[0], host.cq_phase[1], SmallCount,
                            LargeCount));
  endtask

  // WEIGHTED ROUND ROBIN
  // Every queue has work from the start, so a queue may fetch at most WEIGHT
  // descriptors in a row while another one still has some.
  task sq_weights();
    localparam int unsigned PerQueue = 20;
    int unsigned weights[3] = '{255, 1, 1};
    int unsigned fetched[3] = '{0, 0, 0};
    int unsigned longest[3] = '{0, 0, 0};
    int unsigned run = 0;
    int last = -1;
    tb_perf_monitor monitor;

    monitor = watch_ports();
    monitor.log_ar = 1'b1;
    check_reset_values();
    host.setup_cq(0, 128, 1'b0);
    foreach (weights[q]) begin
      host.setup_sq(q, 0, 32, weights[q]);
      regs.expect_read(tb_host::sq_reg(q, QCtrl), {8'd0, 8'(weights[q]), 16'h0001}, 32'h00FF_0001, $sformatf("SQ%0d_CTRL", q));
    end
    host.start_service();
    foreach (weights[q]) for (int i = 0; i < int'(PerQueue); i++) host.submit(host.test_unit_ready(q, 8'(q), 0), 1'b0);
    foreach (weights[q]) host.ring(q);
    host.enable();
    finish(200000);

    foreach (monitor.ar_log[i]) begin
      int q = -1;
      bit other_work = 1'b0;
      foreach (weights[k])
        if (monitor.ar_log[i] >= host.sq_base[k] && monitor.ar_log[i] < host.sq_base[k] + 64'(host.sq_size[k]) * 64'(DescBytes)) q = k;
      if (q < 0) continue;
      foreach (weights[k]) if (k != q && fetched[k] < PerQueue) other_work = 1'b1;
      run = q == last ? run + 1 : 1;
      if (run > longest[q]) longest[q] = run;
      tb_log::check(!other_work || run <= weights[q],
                    $sformatf("SQ %0d of weight %0d fetched descriptor %0d of a run of %0d while another queue had work",
                              q, weights[q], fetched[q], run));
      fetched[q]++;
      last = q;
    end
    foreach (weights[q])
      tb_log::check(fetched[q] == PerQueue, $sformatf("SQ %0d: %0d descriptor reads seen, expected %0d", q, fetched[q], PerQueue));
    $display("measure sq_weights longest_runs=%0d,%0d,%0d (weights %0d, %0d and %0d)", longest[0], longest[1], longest[2],
             weights[0], weights[1], weights[2]);
    g_perf_monitor = null;
  endtask

  // WEIGHTS REWRITTEN UNDER TRAFFIC
  // WEIGHT may be written while a queue is busy, so a turn is held to the
  // largest weight that may be in force during it. Two SQs come first, with
  // one weight flipped between 2 and 1, then five SQs with random weights.
  task sq_weight_rewrite();
    localparam int unsigned FirstCount = 900;
    localparam int unsigned SecondCount = 400;
    localparam int FirstRandom = 2;
    localparam int LastRandom = 6;
    localparam int unsigned RandomCount = 200;
    localparam int RandomCq = 2;
    tb_perf_monitor monitor;
    tb_turn_monitor pair;
    tb_turn_monitor group;
    tb_cmd cmds[$];
    int unsigned weight = 1;
    int unsigned last_weight[MaxQueues];
    int unsigned largest_written = 0;
    int unsigned saved_delay = regs.max_delay;
    int unsigned bad = 0;
    string first_bad;
    string runs;

    monitor = watch_ports();
    monitor.log_axi = 1'b1;
    regs.max_delay = 0;
    check_reset_values();

    // Two SQs filled before CTRL.ENABLE
    host.setup_cq(0, 1024, 1'b0);
    host.setup_cq(1, 512, 1'b0);
    host.setup_sq(0, 0, 1024, 2);
    host.setup_sq(1, 1, 512, 1);
    pair = new(vif, monitor, host);
    pair.add_queue(0, 2);
    pair.add_queue(1, 1);
    for (int i = 0; i < int'(FirstCount); i++) cmds.push_back(host.test_unit_ready(0, 8'h00, 0));
    for (int i = 0; i < int'(SecondCount); i++) cmds.push_back(host.test_unit_ready(1, 8'h01, 0));
    foreach (cmds[i]) host.submit(cmds[i], 1'b0);
    host.ring(0);
    host.ring(1);
    fork
      pair.watch();
    join_none
    host.enable();

    // WEIGHT 1 and 2 in turn while both have work. The CQs are not served
    // until the writes stop, so no other write takes the register port and
    // each gap is exactly the one drawn.
    pair.update();
    while (pair.has_work(0) && pair.has_work(1)) begin
      repeat (rng.range(0, 2)) @(negedge vif.clk);
      pair.rewrite(regs, 0, weight, 1'b1);
      weight = 3 - weight;
      pair.update();
    end
    host.start_service();
    finish(200000);
    pair.stop();
    tb_log::check(pair.fetched[0] == FirstCount && pair.fetched[1] == SecondCount,
                  $sformatf("sq_weight_rewrite: %0d and %0d descriptor reads seen on SQ 0 and 1, expected %0d and %0d",
                            pair.fetched[0], pair.fetched[1], FirstCount, SecondCount));
    tb_log::check(pair.checked > 0 && pair.rewrites > 0,
                  $sformatf("sq_weight_rewrite: %0d reads checked and %0d rewrites on two SQs", pair.checked, pair.rewrites));

    // Five SQs of random weights, filled with the engine disabled
    regs.write(RegCtrl, 32'h0);
    host.setup_cq(RandomCq, 2048, 1'b0);
    group = new(vif, monitor, host);
    for (int q = FirstRandom; q <= LastRandom; q++) begin
      last_weight[q] = random_weight();
      if (last_weight[q] > largest_written) largest_written = last_weight[q];
      host.setup_sq(q, RandomCq, 512, last_weight[q]);
      group.add_queue(q, last_weight[q]);
    end
    for (int q = FirstRandom; q <= LastRandom; q++)
      for (int i = 0; i < int'(RandomCount); i++) begin
        tb_cmd cmd = host.test_unit_ready(q, 8'(q), 0);
        cmds.push_back(cmd);
        host.submit(cmd, 1'b0);
      end
    for (int q = FirstRandom; q <= LastRandom; q++) host.ring(q);
    fork
      group.watch();
      host.serve(RandomCq);
    join_none
    // Short memory reads keep the fetcher quick, so more turns pass in a
    // short run.
    g_cfg.read_latency = 40;
    host.enable();

    // Writes at random times, half of them 0 to 2 cycles after the last
    group.update();
    while (group.busy_queues() >= 2) begin
      int q = rng.range(FirstRandom, LastRandom);
      repeat (rng.chance(50) ? rng.range(0, 2) : rng.range(3, 40)) @(negedge vif.clk);
      last_weight[q] = random_weight();
      if (last_weight[q] > largest_written) largest_written = last_weight[q];
      group.rewrite(regs, q, last_weight[q], 1'b1);
      group.update();
    end
    finish(200000);
    group.stop();
    g_cfg.read_latency = 150;
    for (int q = FirstRandom; q <= LastRandom; q++) begin
      tb_log::check(group.fetched[q] == RandomCount, $sformatf("sq_weight_rewrite: SQ %0d: %0d descriptor reads seen, expected %0d",
                                                               q, group.fetched[q], RandomCount));
      regs.expect_read(tb_host::sq_reg(q, QCtrl), {8'd0, 8'(tb_turn_monitor::stored(last_weight[q])), 3'd0, 5'(RandomCq), 8'd1},
                       32'h00FF_1F01, $sformatf("SQ%0d_CTRL", q));
    end
    tb_log::check(group.checked > 0 && group.rewrites > 0,
                  $sformatf("sq_weight_rewrite: %0d reads checked and %0d rewrites on five SQs", group.checked, group.rewrites));

    // Good status on every command
    foreach (cmds[i])
      if (!cmds[i].completed || cmds[i].answer == null || cmds[i].answer.status() != ScsiGood) begin
        if (bad == 0) first_bad = cmds[i].describe();
        bad++;
      end
    tb_log::check(bad == 0, $sformatf("sq_weight_rewrite: %0d commands not completed with GOOD status, first %s", bad, first_bad));

    runs = $sformatf("%0d", group.longest[FirstRandom]);
    for (int q = FirstRandom + 1; q <= LastRandom; q++) runs = $sformatf("%s,%0d", runs, group.longest[q]);
    $display("measure sq_weight_rewrite longest_runs=%0d,%0d random_longest_runs=%s (SQ 0 rewritten %0d times between weights 2 and 1, SQ 1 of weight 1, then %0d rewrites of five SQs up to weight %0d)",
             pair.longest[0], pair.longest[1], runs, pair.rewrites, group.rewrites, largest_written);
    regs.max_delay = saved_delay;
    g_perf_monitor = null;
  endtask

  // Mostly small weights, so that turns pass often
  function int unsigned random_weight();
    int unsigned pick = rng.range(0, 99);
    if (pick < 5) return 0;
    if (pick < 50) return rng.range(1, 4);
    if (pick < 80) return rng.range(5, 16);
    if (pick < 95) return rng.range(17, 64);
    return rng.range(65, 255);
  endfunction

  // COALESCING COUNT OF 255
  task coalesce_count_255();
    localparam int unsigned Count = 255;
    check_reset_values();
    host.setup_cq(0, 512, 1'b1, Count, 0);
    host.setup_sq(0, 0, 512);
    host.enable();
    for (int i = 0; i < int'(Count) - 1; i++) host.submit(host.test_unit_ready(0, 8'h00, 0), i % 32 == 31 || i == int'(Count) - 2);
    wait_entries(0, Count - 1, 200000);
    hold_irq(0, 1'b0, 500, "with 254 entries and COUNT 255");
    host.submit(host.test_unit_ready(0, 8'h00, 0));
    wait_entries(0, Count, 20000);
    wait_irq(0, 1'b1, 100, "after the 255th entry with COUNT 255");
    take_entries(0);
    wait_irq(0, 1'b0, 10, "after the head doorbell");
    finish(50000);
  endtask

  // FULL GRANT TABLE AND DATA OUT BUFFER
  task grant_table_full();
    localparam int unsigned Writes = 16;
    localparam int unsigned GrantBytes = 1024;
    localparam int unsigned SlowLatency = 3000;
    tb_perf_monitor monitor;
    tb_cmd big;
    tb_dev_task big_task;
    int unsigned rtts;
    int unsigned cycles = 0;

    monitor = watch_ports();
    directed_setup(256, 8192, 4, 64);

    // The link takes no beat while the first segment of a 64 KiB grant is
    // read, so the buffer fills behind it.
    device.grant_sizes = '{65536};
    big = host.write10(0, 8'h00, take_lba(16), 16, 32);
    host.submit(big);
    wait_task(big, big_task);
    while (device.rtt_packets == 0) @(negedge vif.clk);
    g_cfg.tx_ready_percent = 0;
    repeat (3000) @(negedge vif.clk);
    tb_log::check(big_task.received == 0, $sformatf("%0d Data Out bytes arrived while the link took no beat", big_task.received));
    g_cfg.tx_ready_percent = 100;
    wait_completed(big);

    // Sixteen writes of four 1 KiB grants each, while Data Out reads are slow
    device.grant_sizes = '{GrantBytes};
    rtts = device.rtt_packets;
    g_cfg.read_latency = SlowLatency;
    for (int i = 0; i < int'(Writes); i++) host.submit(host.write10(0, 8'(i % 4), take_lba(1), 1, 32));
    while (device.rtt_packets - rtts < 40 && cycles < 60000) begin
      @(negedge vif.clk);
      cycles++;
    end
    repeat (2000) @(negedge vif.clk);
    g_cfg.read_latency = 150;
    finish(400000);
    $display("measure grant_table_full rtts=%0d (%0d in the second part, receive held on %0d cycles)", device.rtt_packets,
             device.rtt_packets - rtts, monitor.rx_low_cycles);
    tb_log::check(device.rtt_packets - rtts == Writes * 4, $sformatf("%0d RTTs for %0d writes of four grants", device.rtt_packets - rtts,
                                                                     Writes));
    g_perf_monitor = null;
  endtask

  // RECEIVE CHECKS ON DATA IN AND RTT
  // Each command takes one bad packet, which is dropped and logged, and then
  // completes through its own good packets.
  task rx_check_errors();
    tb_cmd cmds[$];
    tb_dev_task tasks[$];
    bit [7:0] codes[$] = '{8'h13, 8'h13, 8'h14, 8'h10, 8'h10, 8'h11, 8'h12};
    string cases[$] = '{"a Data In of length 0", "an RTT of count 0", "an RTT past GRANT_LIMIT", "an RTT on a read",
                        "a Data In on a write", "an RTT at a skipped offset", "an RTT past the expected length"};

    directed_setup(256, 8192, 1);
    cmds.push_back(host.read10(0, 8'h00, take_lba(2), 2, 32));
    cmds.push_back(host.write10(0, 8'h01, take_lba(1), 1, 32));
    cmds.push_back(host.write10(0, 8'h02, take_lba(2), 2, 32));
    cmds.push_back(host.read10(0, 8'h03, take_lba(1), 1, 32));
    cmds.push_back(host.write10(0, 8'h04, take_lba(1), 1, 32));
    cmds.push_back(host.write10(0, 8'h05, take_lba(2), 2, 32));
    cmds.push_back(host.write10(0, 8'h06, take_lba(1), 1, 32));
    foreach (cmds[i]) begin
      tb_dev_task task_state;
      cmds[i].manual = 1'b1;
      cmds[i].expected_error = codes[i];
      host.submit(cmds[i]);
      wait_task(cmds[i], task_state);
      tasks.push_back(task_state);
    end

    device.push(tb_device::stray(TypeDataIn, tasks[0].lun, tasks[0].tag, 0, 0));
    device.push(tb_device::stray(TypeRtt, tasks[1].lun, tasks[1].tag, 0, 0));
    device.push(device.make_rtt(tasks[2], 4096));
    device.push(tb_device::stray(TypeRtt, tasks[2].lun, tasks[2].tag, 4096, 4096));
    device.push(tb_device::stray(TypeRtt, tasks[3].lun, tasks[3].tag, 0, 4096));
    device.push(tb_device::stray(TypeDataIn, tasks[4].lun, tasks[4].tag, 0, 512));
    device.push(tb_device::stray(TypeRtt, tasks[5].lun, tasks[5].tag, 4096, 4096));
    device.push(tb_device::stray(TypeRtt, tasks[6].lun, tasks[6].tag, 0, 8192));
    wait_delivered();
    foreach (cmds[i]) expect_log(codes[i], tasks[i].tag, 1, 1, cases[i]);
    repeat (200) @(negedge vif.clk);
    foreach (cmds[i]) tb_log::check(!cmds[i].completed, $sformatf("%s completed after %s", cmds[i].describe(), cases[i]));

    // The good packets, from the offsets the dropped ones left alone
    device.push(device.make_data_in(tasks[0], 8192));
    device.push(device.make_answer(tasks[0]));
    device.push(device.make_data_in(tasks[3], 4096));
    device.push(device.make_answer(tasks[3]));
    foreach (tasks[i]) begin
      if (tasks[i].direction != DirWrite) continue;
      while (tasks[i].granted < tasks[i].transfer) begin
        device.push(device.make_rtt(tasks[i], 4096));
        wait_received(tasks[i], tasks[i].granted);
      end
      device.push(device.make_answer(tasks[i]));
    end
    finish(200000);
    expect_log_empty("the receive checks");
  endtask

  // SCATTER LISTS THAT END TOO SOON
  // Data In past the last entry is not written. Whether the entries after
  // one of length 0 are written is not defined, so that read's data is not
  // compared.
  task list_entry_errors();
    tb_cmd short_list;
    tb_cmd zero_entry;
    directed_setup();
    short_list = host.new_command(0, OpRead10, 8'h00, take_lba(2), 2, DirRead, 0, 32);
    short_list.desc.expected_length = 8192;
    small_scatter(short_list, '{1000, 3096});
    short_list.expected_error = 8'h25;
    host.submit(short_list);
    wait_completed(short_list);
    expect_log(8'h25, -1, 1, 2, "Data In past the last scatter entry");

    zero_entry = host.new_command(0, OpRead10, 8'h01, take_lba(1), 1, DirRead, 0, 32);
    zero_entry.desc.expected_length = 4096;
    small_scatter(zero_entry, '{1000, 0, 3096});
    zero_entry.expected_error = 8'h25;
    zero_entry.skip_read_image = 1'b1;
    host.submit(zero_entry);
    wait_completed(zero_entry);
    expect_log(8'h25, -1, 1, 2, "a scatter entry of length 0");
    finish(100000);
    expect_log_empty("the scatter list errors");
  endtask

  // ONE-BYTE SCATTER ENTRIES
  task one_byte_entries();
    int unsigned mixed[$] = '{1, 3, 1, 1000, 1, 1, 3088, 1};
    int unsigned single[$];
    repeat (64) single.push_back(1);
    directed_setup();
    device.din_segment = 1000;
    for (int i = 0; i < 4; i++) begin
      bit write = i % 2 == 1;
      bit short_list = i >= 2;
      tb_cmd cmd = host.new_command(0, write ? OpWrite10 : OpRead10, 8'(i), take_lba(1), 1, write ? DirWrite : DirRead, 0, 32);
      cmd.desc.expected_length = short_list ? 64 : 4096;
      if (short_list) small_scatter(cmd, single);
      else small_scatter(cmd, mixed);
      host.submit(cmd);
    end
    finish(100000);
  endtask
