  // ABORT AGAINST A RESPONSE WHOSE BUFFER WRITE IS HELD
  // Traffic ahead of the target's Response (a Data In of 4 to 64 KiB, or up
  // to 24 Responses of other commands) keeps the DMA busy while AXI write
  // addresses or data are held or slowed, so the target's Response can wait
  // for its buffer write while the Task Management Response right behind it
  // is received. The Response came first on the link, so it answers the
  // command. A round opens the window when the target's response buffer
  // write is issued after the Task Management Response has been received.
  task tm_abort_races_held_response();
    int unsigned ahead[$] = '{0, 0, 1, 3, 3, 6, 12, 24, 24, 0, 0, 0, 0, 0, 0};  // 0 for a Data In, else Responses
    int unsigned din_bytes[$] = '{65536, 65536, 0, 0, 0, 0, 0, 0, 0, 4096, 4104, 4112, 4136, 4200, 8192};
    int unsigned aw_ready[$] = '{0, 5, 0, 0, 100, 0, 0, 0, 2, 100, 100, 100, 100, 100, 100};
    int unsigned w_ready[$] = '{100, 100, 100, 100, 100, 100, 100, 100, 100, 3, 3, 4, 3, 2, 3};
    int unsigned write_latency[$] = '{150, 600, 150, 150, 3000, 1500, 150, 150, 1500, 150, 150, 150, 150, 150, 150};
    bit sense_ahead[$] = '{0, 0, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0};  // Responses ahead carry 2,000 bytes
    int unsigned opened = 0;
    tm_setup();
    device.tm_policy[0] = TmAnswerManual;
    g_perf_monitor.log_rx = 1'b1;
    foreach (ahead[r]) begin
      tb_cmd others[$];
      tb_cmd target;
      tb_dev_task other_tasks[$];
      tb_dev_task target_task;
      tb_dev_tm request;
      longint unsigned tm_end = 0;

      if (ahead[r] == 0) begin
        others.push_back(host.read10(0, 8'h01, take_lba(16), 16, 48));
      end else begin
        repeat (ahead[r]) begin
          tb_cmd other = host.test_unit_ready(0, 8'h01, 2048);
          if (sense_ahead[r]) other.plan = PlanCheck;
          others.push_back(other);
        end
      end
      target = host.test_unit_ready(0, 8'h00, 64);
      target.plan = PlanCheck;
      target.manual = 1'b1;
      foreach (others[i]) begin
        others[i].manual = 1'b1;
        host.submit(others[i]);
      end
      host.submit(target);
      foreach (others[i]) begin
        tb_dev_task task_state;
        wait_task(others[i], task_state);
        other_tasks.push_back(task_state);
      end
      wait_task(target, target_task);
      host.ring_slot_for(0, TmFunctionAbortTask, target);
      void'(model.expect_tm_for(0, TmFunctionAbortTask, target));
      wait_request(0, request, r);

      g_cfg.aw_ready_percent = aw_ready[r];
      g_cfg.w_ready_percent = w_ready[r];
      g_cfg.write_latency = write_latency[r];
      g_perf_monitor.rx_packets.delete();
      g_perf_monitor.watch_low = target.desc.response_address;
      g_perf_monitor.watch_high = target.desc.response_address + 64'(target.desc.response_length);
      g_perf_monitor.watch_aw_cycle = 0;
      if (ahead[r] == 0) begin
        for (int unsigned sent = 0; sent < din_bytes[r]; sent += 32768)
          device.push(device.make_data_in(other_tasks[0], din_bytes[r] - sent < 32768 ? din_bytes[r] - sent : 32768));
      end else begin
        foreach (other_tasks[i]) begin
          bit [7:0] sense[$];
          for (int b = 0; b < 2000; b++) sense.push_back(8'(b * 5 + i));
          if (sense_ahead[r]) other_tasks[i].answer.set_data(sense);
          device.push(device.make_answer(other_tasks[i]));
        end
      end
      device.push(device.make_answer(target_task));
      device.answer_tm(request, TmAnswerComplete);
      if (aw_ready[r] == 0) begin
        repeat (3000) @(negedge vif.clk);
        g_cfg.aw_ready_percent = 100;
      end
      wait_slot_idle(0, 100000);
      g_cfg.w_ready_percent = 100;
      expect_slot(0, TmServiceComplete, "an abort answered after the target's Response");
      wait_completed(target, 100000);
      tb_log::check(!model.engine_answered(target),
                    $sformatf("round %0d: the device answered the target first but the abort was expected to win", r));
      foreach (g_perf_monitor.rx_packets[i])
        if (g_perf_monitor.rx_packets[i].kind == TypeTmResponse && tm_end == 0) tm_end = g_perf_monitor.rx_packets[i].last_cycle;
      if (tm_end != 0 && g_perf_monitor.watch_aw_cycle > tm_end) opened++;
      tb_log::info($sformatf("tm_abort_races_held_response round %0d: Task Management Response received at %0d, target's buffer write issued at %0d",
                             r, tm_end, g_perf_monitor.watch_aw_cycle));
      if (ahead[r] == 0) begin
        if (other_tasks[0].sent < 65536) device.push(device.make_data_in(other_tasks[0], 65536 - other_tasks[0].sent));
        device.push(device.make_answer(other_tasks[0]));
      end
      foreach (others[i]) wait_completed(others[i], 100000);
      g_cfg.aw_ready_percent = 100;
      g_cfg.w_ready_percent = 100;
      g_cfg.write_latency = 150;
    end
    $display("measure tm_abort_races_held_response rounds_with_buffer_write_after_tm_response=%0d of %0d", opened, ahead.size());
    g_perf_monitor.log_rx = 1'b0;
    finish_tm();
    expect_log_empty("aborts racing held Responses");
  endtask

  // CMD_TIMEOUT RAISED ON AN OLD COMMAND
  // The command has been live for 65,536 ticks and a few more when
  // CMD_TIMEOUT goes from 0 to 1000, so it is already past its window and
  // must expire at the next sweep.
  task tm_timeout_raised();
    localparam longint unsigned Tick = 256;
    localparam longint unsigned Age = 65536 + 16;
    localparam longint unsigned Timeout = 1000;
    tb_cmd cmd;
    tb_dev_task task_state;
    tb_dev_tm request;
    realtime arrived;
    realtime raised;
    longint unsigned seen;
    longint unsigned bound;

    g_cfg.watchdog_cycles = Tick * (Age + Timeout + 64);
    tm_setup();
    set_timers(Tick, 0, 1024);
    device.silent = 1'b1;
    cmd = host.test_unit_ready(0, 8'h00, 32);
    cmd.expected_error = 8'h44;
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, cmd));
    host.submit(cmd);
    wait_task(cmd, task_state);
    arrived = $realtime;
    while (cycles_between(arrived, $realtime) < int'(Tick * Age)) repeat (4096) @(negedge vif.clk);
    tb_log::check(device.tm_count(EscalationSlot) == 0 && !cmd.completed, "the command expired while CMD_TIMEOUT was 0");

    regs.write(RegCmdTimeout, 32'(Timeout));
    raised = regs.write_accepted;
    wait_request(EscalationSlot, request, 0, Tick * (Timeout + 4));
    seen = cycles_between(raised, $realtime);
    bound = 2 * Tick + 8 + WalkBound + 64;
    $display("measure tm_timeout_raised escalation_request_cycles_after_write=%0d limit<=%0d", seen, bound);
    tb_log::check(seen <= bound, $sformatf("a command live for %0d ticks expired %0d cycles after CMD_TIMEOUT was raised to %0d, bound %0d",
                                           Age, seen, Timeout, bound));
    wait_completed(cmd);
    tb_log::check(model.engine_answered(cmd), "the expired command was not aborted");
    expect_log(8'h44, task_state.tag, -1, SourceRecovery, "a timeout raised on an old command");
    device.silent = 1'b0;
    set_timers(Tick, 0, 1024);
    finish_tm();
  endtask

  // TIMEOUT RAISED FROM 0 OVER YOUNG COMMANDS
  // Every tag is live and a few ticks old when CMD_TIMEOUT goes from 0 to
  // 1,000 ticks and back, six times. With 256 live tags each raise meets a
  // tag in the timer's sweep, and none of them is anywhere near old enough
  // to expire. The CQs are served only after the checks, so that an
  // escalation entry cannot end the run before them.
  task tm_timeout_raised_young();
    localparam int unsigned Tick = 256;
    localparam int unsigned Timeout = 1000;
    localparam int unsigned Queues = 4;
    localparam int unsigned PerQueue = 64;
    bit [31:0] count;
    bit [31:0] cause;
    bit [31:0] log_entry;
    realtime sent;

    check_reset_values();
    set_limits(256, 8192, 4);
    for (int q = 0; q < int'(Queues); q++) host.setup_cq(q, 128, 1'b0);
    for (int q = 0; q < int'(Queues); q++) host.setup_sq(q, q, 128);
    host.set_tm_cq(0);
    set_timers(Tick, 0, 1024);
    device.silent = 1'b1;
    host.enable();
    for (int q = 0; q < int'(Queues); q++)
      for (int i = 0; i < int'(PerQueue); i++) host.submit(host.test_unit_ready(q, 8'(i % 4), 32), i == int'(PerQueue) - 1);
    while (device.commands_seen < Queues * PerQueue) @(negedge vif.clk);
    sent = $realtime;
    tb_log::check(device.live.num() == Queues * PerQueue, $sformatf("%0d tags live at the device, expected %0d", device.live.num(),
                                                                    Queues * PerQueue));
    repeat (3 * Tick) @(negedge vif.clk);

    repeat (6) begin
      regs.write(RegCmdTimeout, Timeout);
      repeat (rng.range(4, 40)) @(negedge vif.clk);
      regs.write(RegCmdTimeout, 0);
      repeat (rng.range(4, 40)) @(negedge vif.clk);
    end
    repeat (600) @(negedge vif.clk);

    // At most about ten ticks old, so nothing may have expired.
    tb_log::info($sformatf("tm_timeout_raised_young: raises done %0d cycles after the last Command", cycles_between(sent, $realtime)));
    regs.read(RegErrCount, count);
    regs.read(RegIntCause, cause);
    regs.read(RegErrLog, log_entry);
    tb_log::check(count == 0 && !log_entry[31],
                  $sformatf("ERR_COUNT reads %0d and ERR_LOG 0x%08x after CMD_TIMEOUT went from 0 to %0d and back over commands now %0d ticks old",
                            count, log_entry, Timeout, cycles_between(sent, $realtime) / Tick + 1));
    tb_log::check(!cause[0], $sformatf("INT_CAUSE reads 0x%08x after CMD_TIMEOUT was raised over young commands", cause));
    tb_log::check(device.tm_count(EscalationSlot) == 0,
                  $sformatf("slot 7 sent %0d requests after CMD_TIMEOUT was raised over young commands, first for tag %0d",
                            device.tm_count(EscalationSlot),
                            device.tm_count(EscalationSlot) > 0 ? int'(nth_request(EscalationSlot, 0).target_tag) : -1));
    tb_log::check(host.waiting(0) == 0 && host.waiting(1) == 0 && host.waiting(2) == 0 && host.waiting(3) == 0,
                  $sformatf("%0d entries written before the device answered", host.waiting(0) + host.waiting(1) + host.waiting(2) +
                                                                              host.waiting(3)));

    host.start_service();
    device.silent = 1'b0;
    finish_tm();
  endtask

  // LOGICAL UNIT RESET WHILE ANOTHER LUN STREAMS DATA OUT
  // With DOUT_SEG at 64 KiB a Data Out packet takes 8,196 beats, so the
  // request waits for the end of the packet on the link.
  task tm_lu_reset_write_stream();
    localparam int slot = 2;
    tb_cmd reset_lun[$];
    tb_cmd stream_lun[$];
    int reset_tags[$];
    tb_dev_task unit_ready;
    longint unsigned doorbell;
    longint unsigned deadline;
    longint unsigned request_at = 0;
    longint unsigned bound;
    int unsigned late_segments = 0;
    longint unsigned streamed;

    g_cfg.watchdog_cycles = 2_000_000;
    check_reset_values();
    set_limits(256, 65536, 4);
    host.setup_cq(0, 64, 1'b0);
    host.setup_sq(0, 0, 16);
    host.setup_sq(1, 0, 16);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
    device.grant_sizes = '{131072, 65536, 196608};
    g_perf_monitor.log_tx = 1'b1;

    for (int i = 0; i < 4; i++) stream_lun.push_back(host.write10(1, 8'h01, take_lba(32), 32, 32));
    for (int i = 0; i < 2; i++) reset_lun.push_back(host.write10(0, 8'h00, take_lba(64), 64, 32));
    reset_lun.push_back(host.test_unit_ready(0, 8'h00, 32));
    device.held_luns[0] = 1'b1;
    device.held_luns[1] = 1'b1;
    foreach (reset_lun[i]) host.submit(reset_lun[i]);
    foreach (stream_lun[i]) host.submit(stream_lun[i]);
    foreach (reset_lun[i]) begin
      tb_dev_task task_state;
      wait_task(reset_lun[i], task_state);
      reset_tags.push_back(int'(task_state.tag));
      unit_ready = task_state;
    end
    foreach (stream_lun[i]) begin
      tb_dev_task task_state;
      wait_task(stream_lun[i], task_state);
    end

    // Both LUNs stream, the TEST UNIT READY stays unanswered, and the reset
    // is rung once the first 64 KiB segment has arrived, so no write is done.
    device.release_lun(8'h00);
    device.release_lun(8'h01);
    unit_ready.held = 1'b1;
    do begin
      @(negedge vif.clk);
      streamed = 0;
      foreach (stream_lun[i]) streamed += stream_lun[i].data_out_bytes;
      foreach (reset_lun[i]) streamed += reset_lun[i].data_out_bytes;
    end while (streamed < 65536);
    tb_log::check(device.live.num() == 7, $sformatf("%0d of 7 commands live at the reset", device.live.num()));
    host.ring_slot(slot, TmFunctionLuReset, 8'h00);
    @(negedge vif.clk);
    doorbell = g_perf_monitor.cycle - longint'($floor(($realtime - host.slot_rung_at[slot]) / period));
    void'(model.expect_tm(slot, TmFunctionLuReset));
    wait_slot_idle(slot, 40000);

    // Bound at the ports: 300 cycles, or one cycle after the end of the
    // packet on the link at that point
    deadline = doorbell + WalkBound;
    bound = deadline;
    foreach (g_perf_monitor.tx_packets[i]) begin
      tb_perf_monitor::packet_t packet = g_perf_monitor.tx_packets[i];
      if (packet.kind == TypeTmRequest && int'(packet.tag[2:0]) == slot && packet.first_cycle > doorbell && request_at == 0)
        request_at = packet.first_cycle;
      if (packet.first_cycle <= deadline && (packet.last_cycle >= deadline || packet.last_cycle == 0))
        bound = packet.last_cycle + 1;
    end
    $display("measure tm_lu_reset_write_stream request_cycles_after_doorbell=%0d limit<=%0d (300 or the end of the packet on the link)",
             request_at - doorbell, bound - doorbell);
    tb_log::check(request_at != 0 && request_at <= bound,
                  $sformatf("Logical Unit Reset request %0d cycles after its doorbell, bound %0d", request_at - doorbell, bound - doorbell));

    // No Data Out segment of the reset LUN starts after the request.
    foreach (g_perf_monitor.tx_packets[i]) begin
      tb_perf_monitor::packet_t packet = g_perf_monitor.tx_packets[i];
      if (packet.kind == TypeDataOut && packet.first_cycle > request_at && int'(packet.tag) inside {reset_tags}) late_segments++;
    end
    tb_log::check(late_segments == 0, $sformatf("%0d Data Out segments of the reset LUN started after the request", late_segments));

    host.wait_idle(1_000_000);
    foreach (reset_lun[i])
      tb_log::check(model.engine_answered(reset_lun[i]), $sformatf("%s escaped the reset of its LUN", reset_lun[i].describe()));
    foreach (stream_lun[i])
      tb_log::check(!model.engine_answered(stream_lun[i]), $sformatf("%s on another LUN was aborted", stream_lun[i].describe()));
    g_perf_monitor.log_tx = 1'b0;

    // An RTT of the reset LUN that reaches the engine between the walk and
    // the device's reset is dropped and logged with 0x18.
    log_count_unknown = 1'b1;
    finish_tm();
    for (int i = 0; i < 40; i++) begin
      bit [31:0] value;
      regs.read(RegErrLog, value);
      if (!value[31]) break;
      tb_log::check(value[7:0] == 8'h18 && int'(value[15:8]) inside {reset_tags},
                    $sformatf("ERR_LOG reads 0x%08x after a reset under Data Out, expected only 0x18 on the reset LUN", value));
    end
    expect_log_empty("a reset under Data Out");
  endtask
