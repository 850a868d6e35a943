class tb_tm_tests extends tb_tests;
  typedef struct {
    bit [7:0] tag;
    realtime at;                             // rising edge of the first beat
  } request_beat_t;

  typedef struct {
    bit [7:0] code;
    int tag;                                 // negative: not checked
    int source;
  } log_item_t;

  localparam int unsigned WalkBound = 300;   // doorbell to the request's first beat
  localparam int unsigned SourceRegs = 5;
  localparam int unsigned SourceRecovery = 6;
  localparam bit [31:0] CauseError = 32'h1;
  localparam bit [31:0] CauseFatal = 32'h2;
  localparam bit [31:0] CauseTm = 32'h8;

  request_beat_t request_beats[$];
  realtime period;

  function new(virtual tb_ctl_if vif, longint unsigned seed);
    super.new(vif, seed);
    g_perf_monitor = new();
    device.model = model;
  endfunction

  virtual task run(string name);
    realtime start;
    @(posedge vif.clk);
    start = $realtime;
    @(posedge vif.clk);
    period = $realtime - start;
    fork
      watch_transmit();
    join_none
    case (name)
      "tm_registers": tm_registers();
      "tm_abort_races_response": tm_abort_races_response();
      "tm_rtt_while_aborting": tm_rtt_while_aborting();
      "tm_failed_abort_lost_rtt": tm_failed_abort_lost_rtt();
      "tm_lu_reset_other_lun": tm_lu_reset_other_lun();
      "tm_lu_reset_stalled_command": tm_lu_reset_stalled_command();
      "tm_walk_join": tm_walk_join();
      "tm_clear_task_set": reset_under_traffic(TmFunctionClearTaskSet);
      "tm_target_reset": reset_under_traffic(TmFunctionTargetReset);
      "tm_escalation_fatal": tm_escalation_fatal();
      "tm_expire_together": tm_expire_together();
      "tm_dout_read_error_abort": tm_dout_read_error_abort();
      "tm_timeout_max": tm_timeout_max();
      "tm_reject_slot": tm_reject_slot();
      "tm_software_slot_timeout": tm_software_slot_timeout();
      "tm_stale_answer_after_timeout": tm_stale_answer_after_timeout();
      "tm_lu_reset_query": tm_lu_reset_query();
      "tm_abort_queued_command": tm_abort_queued_command();
      "tm_escalation_response_race": tm_escalation_response_race();
      "tm_abort_targets_query_tag": tm_abort_targets_query_tag();
      "tm_query_task": tm_query_task();
      "tm_slot_busy_doorbell": tm_slot_busy_doorbell();
      "tm_random": tm_random();
      "tm_abort_races_held_response": tm_abort_races_held_response();
      "tm_timeout_raised": tm_timeout_raised();
      "tm_timeout_raised_young": tm_timeout_raised_young();
      "tm_lu_reset_write_stream": tm_lu_reset_write_stream();
      "query_write_cases": query_write_cases();
      "query_write_abort": query_write_abort();
      "query_write_early_answer": query_write_early_answer();
      "tm_stress": tm_stress();
      "tm_abort_slow_list": tm_abort_slow_list();
      "tm_outcomes": tm_outcomes();
      "tm_abort_phases": tm_abort_phases();
      "tm_abort_list_queued": tm_abort_list_queued();
      default: begin
        bit found;
        run_recovery(name, found);
        if (!found) super.run(name);
      end
    endcase
  endtask

  // TRANSMIT WATCH
  // The port monitor keeps the start of the packet on the transmit stream,
  // and a new start is seen at the falling edge after its first beat.
  task watch_transmit();
    longint unsigned last_start = 0;
    forever begin
      @(negedge vif.clk);
      if (g_perf_monitor.tx_start != last_start) begin
        last_start = g_perf_monitor.tx_start;
        if (g_perf_monitor.tx_type == TypeTmRequest)
          request_beats.push_back('{tag: g_perf_monitor.tx_tag, at: $realtime - period / 2});
      end
    end
  endtask

  // Cycles from the slot's last doorbell to the first beat of its request,
  // or -1 when none has left yet
  function int request_latency(int slot);
    foreach (request_beats[i])
      if (int'(request_beats[i].tag[2:0]) == slot && request_beats[i].at > host.slot_rung_at[slot])
        return int'((request_beats[i].at - host.slot_rung_at[slot]) / period);
    return -1;
  endfunction

  function int unsigned cycles_between(realtime first, realtime last);
    return int'((last - first) / period);
  endfunction

  // SETUP
  task tm_setup(int unsigned tag_limit = 256, int unsigned cq_size = 64, int unsigned queues = 1);
    check_reset_values();
    set_limits(tag_limit, 8192, 4);
    host.setup_cq(0, cq_size, 1'b0);
    for (int q = 0; q < int'(queues); q++) host.setup_sq(q, 0, 16);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
  endtask

  task set_timers(int unsigned tick, int unsigned cmd_timeout, int unsigned tm_timeout);
    regs.write(RegTick, tick);
    regs.write(RegCmdTimeout, cmd_timeout);
    regs.write(RegTmTimeout, tm_timeout);
    regs.expect_read(RegTick, tick < 256 ? 256 : tick, 32'hFFFF, "TICK");
    regs.expect_read(RegCmdTimeout, cmd_timeout, 32'h7FFF, "CMD_TIMEOUT");
    regs.expect_read(RegTmTimeout, tm_timeout == 0 ? 1 : tm_timeout, 32'h7FFF, "TM_TIMEOUT");
  endtask

  // WAITS
  function tb_dev_tm nth_request(int slot, int unsigned index);
    int unsigned count = 0;
    foreach (device.tm_requests[i]) begin
      if (device.tm_requests[i].slot != slot) continue;
      if (count == index) return device.tm_requests[i];
      count++;
    end
    return null;
  endfunction

  // Waits for request number index (from 0) of a slot to reach the device.
  task wait_request(int slot, output tb_dev_tm request, input int unsigned index = 0,
                    input longint unsigned max_cycles = 20000);
    request = null;
    for (longint unsigned i = 0; i < max_cycles && request == null; i++) begin
      @(negedge vif.clk);
      request = nth_request(slot, index);
    end
    if (request == null) begin
      tb_log::error($sformatf("request %0d of slot %0d not on the link within %0d cycles", index, slot, max_cycles));
      report_open();
      $fatal(1, "no Task Management Request");
    end
  endtask

  task wait_slot_idle(int slot, int unsigned max_cycles = 20000);
    bit [31:0] value;
    int unsigned cycles = 0;
    do begin
      regs.read(host.slot_reg(slot, SlotStatus), value);
      repeat (4) @(negedge vif.clk);
      cycles += 8;
    end while (value[0] && cycles < max_cycles);
    tb_log::check(!value[0], $sformatf("slot %0d still BUSY after %0d cycles (TM_STATUS 0x%08x)", slot, max_cycles, value));
  endtask

  task expect_slot(int slot, bit [7:0] response, string what);
    bit [31:0] expected = tb_model::slot_status(response);
    regs.expect_read(host.slot_reg(slot, SlotStatus), expected, expected[3:1] == 3'd1 ? 32'hFF0F : 32'h000F,
                     $sformatf("TM_STATUS of slot %0d after %s", slot, what));
  endtask

  task wait_tm_entries(longint unsigned max_cycles = 100000);
    longint unsigned cycles = 0;
    while (model.tm_open() > 0 && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(model.tm_open() == 0, $sformatf("%0d task management entries missing after %0d cycles", model.tm_open(), max_cycles));
  endtask

  task finish_tm(longint unsigned max_cycles = 400000);
    wait_tm_entries(max_cycles);
    finish(max_cycles);
  endtask

  // Pops as many ERR_LOG entries as listed, in any order.
  task expect_logs(log_item_t items[$], string what);
    repeat (items.size()) begin
      bit [31:0] value;
      int found = -1;
      regs.read(RegErrLog, value);
      expected_log_errors++;
      foreach (items[i]) begin
        if (found < 0 && value[31] && value[7:0] == items[i].code && (items[i].tag < 0 || value[15:8] == 8'(items[i].tag))
            && (items[i].source < 0 || value[19:17] == 3'(items[i].source)))
          found = i;
      end
      tb_log::check(found >= 0, $sformatf("ERR_LOG after %s reads 0x%08x, expected one of %p", what, value, items));
      if (found >= 0) items.delete(found);
    end
  endtask

  task wait_fatal(bit level, int unsigned max_cycles);
    bit [31:0] value;
    int unsigned cycles = 0;
    do begin
      regs.read(RegStatus, value);
      repeat (16) @(negedge vif.clk);
      cycles += 20;
    end while (value[1] != level && cycles < max_cycles);
    tb_log::check(value[1] == level, $sformatf("STATUS reads 0x%08x, expected FATAL %0d within %0d cycles", value, level, max_cycles));
  endtask

  // Submits commands and waits until the device holds every one of them.
  task submit_held(tb_cmd cmds[$]);
    foreach (cmds[i]) host.submit(cmds[i]);
    foreach (cmds[i]) begin
      tb_dev_task task_state;
      wait_task(cmds[i], task_state);
    end
  endtask

  task wait_device_idle(int unsigned max_cycles = 200000);
    int unsigned cycles = 0;
    while (device.live.num() > 0 && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
  endtask

  // REGISTERS
  task tm_registers();
    bit [31:0] value;
    check_reset_values();
    regs.expect_read(RegTmCq, 32'h0, 32'hFFFF_FFFF, "TM_CQ");
    regs.expect_read(RegIntCause, 32'h0, 32'hFFFF_FFFF, "INT_CAUSE");
    regs.expect_read(RegIntMask, 32'h0, 32'hFFFF_FFFF, "INT_MASK");
    regs.expect_read(RegTick, 32'd4096, 32'hFFFF_FFFF, "TICK");
    regs.expect_read(RegCmdTimeout, 32'd0, 32'hFFFF_FFFF, "CMD_TIMEOUT");
    regs.expect_read(RegTmTimeout, 32'd1024, 32'hFFFF_FFFF, "TM_TIMEOUT");
    for (int s = 0; s < 8; s++) begin
      regs.expect_read(host.slot_reg(s, SlotReq), 32'h0, 32'hFFFF_FFFF, $sformatf("TM_REQ %0d", s));
      regs.expect_read(host.slot_reg(s, SlotCmdId), 32'h0, 32'hFFFF_FFFF, $sformatf("TM_CMD_ID %0d", s));
      regs.expect_read(host.slot_reg(s, SlotDoorbell), 32'h0, 32'hFFFF_FFFF, $sformatf("TM_DOORBELL %0d", s));
      regs.expect_read(host.slot_reg(s, SlotStatus), 32'h0, 32'hFFFF_FFFF, $sformatf("TM_STATUS %0d", s));
    end

    // Clamping and field widths
    regs.write(RegTick, 32'h0);
    regs.expect_read(RegTick, 32'd256, 32'hFFFF_FFFF, "TICK after writing 0");
    regs.write(RegTick, 32'd255);
    regs.expect_read(RegTick, 32'd256, 32'hFFFF_FFFF, "TICK after writing 255");
    regs.write(RegTick, 32'h0001_2345);
    regs.expect_read(RegTick, 32'h2345, 32'hFFFF_FFFF, "TICK after writing 0x12345");
    regs.write(RegTick, 32'd65535);
    regs.expect_read(RegTick, 32'd65535, 32'hFFFF_FFFF, "TICK after writing 65535");
    regs.write(RegCmdTimeout, 32'hFFFF_FFFF);
    regs.expect_read(RegCmdTimeout, 32'h7FFF, 32'hFFFF_FFFF, "CMD_TIMEOUT after writing all ones");
    regs.write(RegCmdTimeout, 32'h0);
    regs.expect_read(RegCmdTimeout, 32'h0, 32'hFFFF_FFFF, "CMD_TIMEOUT after writing 0");
    regs.write(RegTmTimeout, 32'h0);
    regs.expect_read(RegTmTimeout, 32'd1, 32'hFFFF_FFFF, "TM_TIMEOUT after writing 0");
    regs.write(RegTmTimeout, 32'h0000_8005);
    regs.expect_read(RegTmTimeout, 32'd5, 32'hFFFF_FFFF, "TM_TIMEOUT after writing 0x8005");
    regs.write(RegTmTimeout, 32'd1024);
    regs.write(RegTick, 32'd4096);
    regs.write(RegTmCq, 32'hFFFF_FFFF);
    regs.expect_read(RegTmCq, 32'h1F, 32'hFFFF_FFFF, "TM_CQ after writing all ones");
    regs.write(RegIntMask, 32'hFFFF_FFFF);
    regs.expect_read(RegIntMask, 32'hF, 32'hF, "INT_MASK after writing all ones");
    regs.write(RegIntMask, 32'h0);
    regs.write(RegIntCause, 32'hF);
    regs.expect_read(RegIntCause, 32'h0, 32'hFFFF_FFFF, "INT_CAUSE after writing ones to clear bits");

    // Request fields of slots 0 to 6 take writes while idle, slot 7 takes none.
    for (int s = 0; s < 8; s++) begin
      regs.write(host.slot_reg(s, SlotReq), 32'hFFFF_FFFF);
      regs.write(host.slot_reg(s, SlotCmdId), 32'hFFFF_0000 | 32'(s * 4097));
    end
    for (int s = 0; s < 8; s++) begin
      regs.expect_read(host.slot_reg(s, SlotReq), s == EscalationSlot ? 32'h0 : 32'h001F_FFFF, 32'hFFFF_FFFF, $sformatf("TM_REQ %0d", s));
      regs.expect_read(host.slot_reg(s, SlotCmdId), s == EscalationSlot ? 32'h0 : 32'(s * 4097), 32'hFFFF_FFFF, $sformatf("TM_CMD_ID %0d", s));
      regs.expect_read(host.slot_reg(s, SlotDoorbell), 32'h0, 32'hFFFF_FFFF, $sformatf("TM_DOORBELL %0d", s));
    end

    // A doorbell with bit 0 clear, and one for slot 7, start nothing.
    regs.write(host.slot_reg(1, SlotDoorbell), 32'hFFFF_FFFE);
    regs.write(host.slot_reg(EscalationSlot, SlotDoorbell), 32'h1);
    repeat (50) @(negedge vif.clk);
    regs.expect_read(host.slot_reg(1, SlotStatus), 32'h0, 32'hFFFF_FFFF, "TM_STATUS 1 after a doorbell write of bit 0 clear");
    regs.expect_read(host.slot_reg(EscalationSlot, SlotStatus), 32'h0, 32'hFFFF_FFFF, "TM_STATUS 7 after a doorbell write");

    // An unknown function ends at once with outcome 6 and raises INT_CAUSE.TM.
    host.setup_cq(0, 16, 1'b1, 255, 0);
    host.setup_cq(1, 16, 1'b0);
    host.setup_sq(0, 1, 16);
    regs.write(RegTmCq, 32'h0);
    host.tm_cq = 0;
    host.enable();
    void'(model.expect_tm(2, 8'h02, 0, 16'h0, ResponseInvalid));
    host.ring_slot(2, 8'h02, 8'h05, 3, 16'h1234);
    wait_entries(0, 1);
    take_entries(0);
    expect_slot(2, ResponseInvalid, "an unknown function");
    regs.expect_read(host.slot_reg(2, SlotReq), 32'h0003_0502, 32'hFFFF_FFFF, "TM_REQ 2 after its request");
    regs.expect_read(RegIntCause, CauseTm, 32'hFFFF_FFFF, "INT_CAUSE after a task management entry");
    hold_irq(0, 1'b0, 50, "with INT_CAUSE.TM set and INT_MASK clear");
    regs.write(RegIntMask, CauseTm);
    wait_irq(0, 1'b1, 10, "with INT_CAUSE.TM set and unmasked");
    regs.write(RegIntCause, CauseTm);
    wait_irq(0, 1'b0, 10, "after INT_CAUSE.TM was cleared");
    regs.expect_read(RegIntCause, 32'h0, 32'hFFFF_FFFF, "INT_CAUSE after writing 1 to TM");
    regs.write(RegIntMask, 32'h0);

    // TM_CQ moves the entries to another CQ.
    host.set_tm_cq(1);
    void'(model.expect_tm(0, 8'h00, 0, 16'h0, ResponseInvalid));
    host.ring_slot(0, 8'h00, 8'h00);
    wait_entries(1, 1);
    take_entries(1);
    expect_slot(0, ResponseInvalid, "an unknown function");
    regs.write(RegIntCause, CauseTm);
    tb_log::check(device.tm_count(-1) == 0, "a request with an unknown function reached the link");

    host.start_service();
    host.submit(host.test_unit_ready(0, 8'h00, 16));
    finish_tm(100000);
  endtask

  // ABORT AGAINST THE RESPONSE
  task tm_abort_races_response();
    tb_cmd first;
    tb_cmd second;
    tb_dev_task first_task;
    tb_dev_task second_task;
    tb_dev_tm request;

    tm_setup();
    device.tm_policy[0] = TmAnswerManual;
    first = host.read10(0, 8'h00, take_lba(8), 8, 64);
    first.manual = 1'b1;
    second = host.read10(0, 8'h00, take_lba(8), 8, 64);
    second.manual = 1'b1;
    host.submit(first);
    host.submit(second);
    wait_task(first, first_task);
    wait_task(second, second_task);

    // Response ahead of FUNCTION COMPLETE: the command keeps its own status.
    device.push(device.make_data_in(first_task, 32768));
    host.ring_slot_for(0, TmFunctionAbortTask, first);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, first));
    wait_request(0, request, 0);
    device.push(device.make_answer(first_task));
    device.answer_tm(request, TmAnswerComplete);
    wait_slot_idle(0);
    expect_slot(0, TmServiceComplete, "an abort that lost the race");
    wait_completed(first);
    tb_log::check(!model.engine_answered(first), "the first command was aborted although its Response came first");

    // FUNCTION COMPLETE ahead of the Response, which is then late.
    device.push(device.make_data_in(second_task, 12288));
    host.ring_slot_for(0, TmFunctionAbortTask, second);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, second));
    wait_request(0, request, 1);
    device.answer_tm(request, TmAnswerComplete);
    device.push(device.make_answer(second_task));
    expected_late++;
    tb_log::check(model.engine_answered(second), "the device did not abort the second command");
    wait_slot_idle(0);
    expect_slot(0, TmServiceComplete, "an abort that won the race");
    wait_delivered();
    finish_tm();
    expect_log_empty("an abort racing a Response");
  endtask

  // RTT FOR AN ABORTING TAG
  task tm_rtt_while_aborting();
    tb_cmd write_cmd;
    tb_dev_task write_task;
    tb_dev_tm request;
    int unsigned packets_before;

    tm_setup();
    device.tm_policy[0] = TmAnswerManual;
    write_cmd = host.write10(0, 8'h00, take_lba(8), 8, 48);
    write_cmd.manual = 1'b1;
    host.submit(write_cmd);
    wait_task(write_cmd, write_task);
    device.push(device.make_rtt(write_task, 8192));
    wait_received(write_task, 8192);

    host.ring_slot_for(0, TmFunctionAbortTask, write_cmd);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, write_cmd));
    wait_request(0, request);
    packets_before = device.data_out_packets;
    device.push(device.make_rtt(write_task, 8192));
    wait_delivered();
    expect_log(8'h18, write_task.tag, 1, -1, "an RTT for an aborting tag");
    repeat (500) @(negedge vif.clk);
    tb_log::check(device.data_out_packets == packets_before,
                  $sformatf("%0d Data Out packets for an RTT of an aborting tag", device.data_out_packets - packets_before));

    write_cmd.allowed_errors = '{8'h18};
    device.answer_tm(request, TmAnswerComplete);
    wait_slot_idle(0);
    expect_slot(0, TmServiceComplete, "the abort");
    finish_tm();
    expect_log_empty("an RTT for an aborting tag");
  endtask

  // FAILED ABORT AFTER A DROPPED RTT
  task tm_failed_abort_lost_rtt();
    tb_cmd write_cmd;
    tb_dev_task write_task;
    tb_dev_tm request;

    tm_setup();
    device.tm_policy[0] = TmAnswerManual;
    write_cmd = host.write10(0, 8'h01, take_lba(8), 8, 48);
    write_cmd.manual = 1'b1;
    host.submit(write_cmd);
    wait_task(write_cmd, write_task);
    device.push(device.make_rtt(write_task, 8192));
    wait_received(write_task, 8192);

    host.ring_slot_for(0, TmFunctionAbortTask, write_cmd);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, write_cmd));
    wait_request(0, request);
    device.push(device.make_rtt(write_task, 8192));
    wait_delivered();
    expect_log(8'h18, write_task.tag, 1, -1, "an RTT for an aborting tag");
    device.answer_tm(request, TmAnswerFailed);
    wait_slot_idle(0);
    expect_slot(0, TmServiceFailed, "a failed abort");

    // The tag lost traffic, so it expires at once and escalation aborts it.
    write_cmd.allowed_errors = '{8'h18};
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, write_cmd));
    wait_request(EscalationSlot, request, 0, 20000);
    tb_log::check(request.target == write_cmd, $sformatf("escalation aborts tag %0d, not the command that lost its RTT", request.target_tag));
    wait_completed(write_cmd);
    tb_log::check(model.engine_answered(write_cmd), "the escalated abort did not stop the write");
    finish_tm();
    expect_log_empty("a failed abort");
  endtask

  // LOGICAL UNIT RESET WHILE ANOTHER LUN STREAMS
  task lu_reset_phase(int unsigned queues, int unsigned tags);
    tb_cmd reset_lun[$];
    tb_cmd stream_lun[$];
    int unsigned cycles = 0;
    int latency;
    int slot = 1;

    device.held_luns[0] = 1'b1;
    device.held_luns[1] = 1'b1;
    device.din_segment = 1024;
    for (int i = 0; i < int'(tags); i++) begin
      int sq = i % int'(queues);
      if (i % 2 == 0) begin
        int unsigned pick = rng.range(0, 2);
        reset_lun.push_back(pick == 0 ? host.test_unit_ready(sq, 8'h00, 32)
                            : pick == 1 ? host.read10(sq, 8'h00, take_lba(1), 1, 32) : host.write10(sq, 8'h00, take_lba(1), 1, 32));
      end else begin
        stream_lun.push_back(host.read10(sq, 8'h01, take_lba(tags > 4 ? 1 : 4), tags > 4 ? 1 : 4, 32));
      end
    end
    for (int i = 0; i < int'(tags); i++) host.submit(i % 2 == 0 ? reset_lun[i / 2] : stream_lun[i / 2]);
    while (device.live.num() < int'(tags) && cycles < 200000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(device.live.num() == int'(tags), $sformatf("%0d of %0d tags reached the device", device.live.num(), tags));

    // LUN 1 streams, then LUN 0 is reset with every tag in flight.
    device.release_lun(8'h01);
    repeat (100) @(negedge vif.clk);
    host.ring_slot(slot, TmFunctionLuReset, 8'h00);
    void'(model.expect_tm(slot, TmFunctionLuReset));
    wait_slot_idle(slot);
    latency = request_latency(slot);
    tb_log::info($sformatf("tm_lu_reset_other_lun: %0d queues, %0d tags in flight: doorbell to first request beat %0d cycles",
                           queues, tags, latency));
    tb_log::check(latency >= 0 && latency <= int'(WalkBound),
                  $sformatf("Logical Unit Reset request %0d cycles after its doorbell with %0d tags, bound %0d", latency, tags, WalkBound));
    foreach (reset_lun[i])
      tb_log::check(model.engine_answered(reset_lun[i]), $sformatf("%s escaped the reset of its LUN", reset_lun[i].describe()));
    device.release_lun(8'h00);
    host.wait_idle(400000);
    foreach (stream_lun[i])
      tb_log::check(!model.engine_answered(stream_lun[i]), $sformatf("%s on another LUN was aborted", stream_lun[i].describe()));
    wait_tm_entries();
  endtask

  task tm_lu_reset_other_lun();
    bit [31:0] value;
    int unsigned polls = 0;
    g_cfg.watchdog_cycles = 3_000_000;
    check_reset_values();
    host.setup_cq(0, 1024, 1'b0);
    for (int q = 0; q < 32; q++) host.setup_sq(q, 0, 16);
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
    lu_reset_phase(32, 256);

    regs.write(RegCtrl, 32'h0);
    do begin
      regs.read(RegStatus, value);
      polls++;
    end while (!value[0] && polls < 1000);
    set_limits(4, 8192, 4);
    host.enable();
    lu_reset_phase(1, 4);
    finish_tm();
  endtask

  // COMMAND HELD ON THE LINK AT A RESET
  // Transmit ready is held low while the doorbell is rung at several delays
  // after the command was posted. A command that reaches the device ahead of
  // the request was offered before the doorbell and must be in scope, and
  // the device model aborts it, so a command left out would never complete.
  task tm_lu_reset_stalled_command();
    int unsigned delays[$] = '{0, 60, 120, 160, 200, 240, 280, 320, 400, 2000};
    int unsigned in_scope = 0;
    tm_setup();
    foreach (delays[r]) begin
      tb_cmd cmd = host.test_unit_ready(0, 8'h00, 32);
      g_cfg.tx_ready_percent = 0;
      repeat (4) @(negedge vif.clk);
      host.submit(cmd);
      repeat (delays[r]) @(negedge vif.clk);
      host.ring_slot(0, TmFunctionLuReset, 8'h00);
      void'(model.expect_tm(0, TmFunctionLuReset));
      repeat (400) @(negedge vif.clk);
      g_cfg.tx_ready_percent = 100;
      wait_slot_idle(0);
      wait_completed(cmd);
      if (model.engine_answered(cmd)) in_scope++;
      if (r == delays.size() - 1)
        tb_log::check(model.engine_answered(cmd), "a Command stalled on the link for 2000 cycles was left out of the reset");
    end
    tb_log::info($sformatf("tm_lu_reset_stalled_command: command in scope in %0d of %0d rounds", in_scope, delays.size()));
    finish_tm();
  endtask

  // SLOTS JOINING ONE WALK
  task tm_walk_join();
    tb_cmd cmds[$];
    tb_cmd by_lun[8][$];
    int latency;
    int unsigned worst = 0;
    g_cfg.watchdog_cycles = 2_000_000;
    tm_setup(256, 512, 16);
    device.tm_delay = 300;
    for (int lun = 0; lun < 8; lun++) device.held_luns[lun] = 1'b1;
    for (int i = 0; i < 128; i++) begin
      tb_cmd cmd = i % 3 == 0 ? host.read10(i % 16, 8'(i % 8), take_lba(1), 1, 16) : host.test_unit_ready(i % 16, 8'(i % 8), 16);
      cmds.push_back(cmd);
      by_lun[i % 8].push_back(cmd);
    end
    submit_held(cmds);

    // An Abort Task walk, a reset joining it, then every software slot busy
    host.ring_slot_for(0, TmFunctionAbortTask, by_lun[0][3]);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, by_lun[0][3]));
    repeat (20) @(negedge vif.clk);
    host.ring_slot(1, TmFunctionLuReset, 8'h02);
    void'(model.expect_tm(1, TmFunctionLuReset));
    host.ring_slot_for(2, TmFunctionQueryTask, by_lun[3][5]);
    void'(model.expect_tm_for(2, TmFunctionQueryTask, by_lun[3][5]));
    host.ring_slot(3, TmFunctionClearTaskSet, 8'h04);
    void'(model.expect_tm(3, TmFunctionClearTaskSet));
    host.ring_slot_for(4, TmFunctionAbortTask, by_lun[5][1]);
    void'(model.expect_tm_for(4, TmFunctionAbortTask, by_lun[5][1]));
    host.ring_slot(5, TmFunctionLuReset, 8'h06);
    void'(model.expect_tm(5, TmFunctionLuReset));
    host.ring_slot(6, TmFunctionClearTaskSet, 8'h07);
    void'(model.expect_tm(6, TmFunctionClearTaskSet));
    for (int s = 0; s < 7; s++) begin
      tb_dev_tm request;
      wait_request(s, request);
      latency = request_latency(s);
      if (latency > int'(worst) || latency < 0) worst = latency < 0 ? 32'hFFFF_FFFF : latency;
      tb_log::check(latency >= 0 && latency <= int'(WalkBound),
                    $sformatf("slot %0d request %0d cycles after its doorbell, bound %0d", s, latency, WalkBound));
    end
    tb_log::info($sformatf("tm_walk_join: longest doorbell to request %0d cycles with 7 slots walking over 128 tags", worst));
    for (int s = 0; s < 7; s++) wait_slot_idle(s);
    tb_log::check(model.engine_answered(by_lun[0][3]) && model.engine_answered(by_lun[5][1]), "an Abort Task target was not aborted");
    for (int i = 0; i < by_lun[2].size(); i++)
      tb_log::check(model.engine_answered(by_lun[2][i]), "a LUN 2 command escaped the reset");
    tb_log::check(!model.engine_answered(by_lun[3][5]), "Query Task aborted its target");
    for (int lun = 0; lun < 8; lun++) device.release_lun(8'(lun));
    finish_tm(600000);
  endtask

  // CLEAR TASK SET AND TARGET RESET UNDER TRAFFIC
  task reset_under_traffic(bit [7:0] function_code);
    int unsigned rounds = 3;
    g_cfg.watchdog_cycles = 2_000_000;
    tm_setup(64, 64, 2);
    log_count_unknown = 1'b1;
    device.first_delay_max = 1500;
    submitters = 2;
    for (int q = 0; q < 2; q++) begin
      automatic int sq = q;
      fork
        begin
          for (int i = 0; i < 30; i++) begin
            int unsigned blocks = rng.range(1, 6);
            bit [7:0] lun = 8'(rng.range(0, 3));
            int unsigned pick = rng.range(0, 9);
            host.submit(pick < 4 ? host.read10(sq, lun, take_lba(blocks), blocks, 40)
                        : pick < 8 ? host.write10(sq, lun, take_lba(blocks), blocks, 40) : host.test_unit_ready(sq, lun, 40));
            if (rng.chance(20)) repeat (rng.range(1, 300)) @(negedge vif.clk);
          end
          submitters--;
        end
      join_none
    end
    for (int r = 0; r < int'(rounds); r++) begin
      bit [7:0] lun = function_code == TmFunctionTargetReset ? 8'h00 : 8'(r + 1);
      int slot = r * 2;
      repeat (rng.range(800, 2500)) @(negedge vif.clk);
      tb_log::info($sformatf("%0d tags live at the device at the request", device.live.num()));
      host.ring_slot(slot, function_code, lun);
      void'(model.expect_tm(slot, function_code));
      wait_slot_idle(slot);
      wait_tm_entries(50000);
    end
    while (submitters > 0) @(negedge vif.clk);
    finish_tm();
    drain_log();
    tb_log::info($sformatf("%0d tasks aborted by %0d requests", device.tasks_aborted, rounds));
    tb_log::check(device.tasks_aborted > 0, "no request found a task to abort");
  endtask

  // ESCALATION TO DEVICE LOST
  task tm_escalation_fatal();
    tb_cmd cmds[$];
    tb_cmd escalated;
    tb_cmd late_cmd;
    tb_dev_tm request;
    log_item_t logs[$];
    bit [31:0] value;
    bit [31:0] head;

    tm_setup();
    set_timers(256, 16, 2);
    device.silent = 1'b1;
    device.tm_policy[EscalationSlot] = TmAnswerNever;
    cmds.push_back(host.read10(0, 8'h00, take_lba(4), 4, 48));
    cmds.push_back(host.write10(0, 8'h01, take_lba(2), 2, 48));
    cmds.push_back(host.test_unit_ready(0, 8'h00, 48));
    cmds.push_back(host.test_unit_ready(0, 8'h02, 48));
    foreach (cmds[i]) begin
      model.expect_engine_answer(cmds[i], ResponseDeviceLost);
      cmds[i].expected_error = 8'h44;
      logs.push_back('{code: 8'h44, tag: -1, source: SourceRecovery});
    end
    submit_held(cmds);

    // Abort Task, Logical Unit Reset and Target Reset for one expired tag
    wait_request(EscalationSlot, request, 0, 20000);
    escalated = request.target;
    if (escalated == null) $fatal(1, "escalation aborts a tag the device never saw");
    tb_log::check(request.function_code == TmFunctionAbortTask, $sformatf("first escalation step is %s", request.describe()));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, escalated, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionLuReset, escalated, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionTargetReset, escalated, ResponseTimedOut));
    wait_request(EscalationSlot, request, 1, 20000);
    tb_log::check(request.function_code == TmFunctionLuReset && request.lun == escalated.desc.lun,
                  $sformatf("second escalation step is %s, expected a Logical Unit Reset of LUN 0x%02x", request.describe(),
                            escalated.desc.lun));
    wait_request(EscalationSlot, request, 2, 20000);
    tb_log::check(request.function_code == TmFunctionTargetReset, $sformatf("third escalation step is %s", request.describe()));
    wait_fatal(1'b1, 20000);
    foreach (cmds[i]) wait_completed(cmds[i], 20000);
    wait_tm_entries();
    repeat (3) logs.push_back('{code: 8'h42, tag: EscalationSlot, source: SourceRecovery});
    logs.push_back('{code: 8'h43, tag: -1, source: SourceRecovery});
    expect_logs(logs, "device lost");
    regs.expect_read(RegIntCause, CauseError | CauseFatal | CauseTm, 32'hF, "INT_CAUSE after device lost");
    regs.write(RegIntCause, CauseError | CauseFatal | CauseTm);
    regs.expect_read(RegIntCause, 32'h0, 32'hF, "INT_CAUSE after clearing");
    tb_log::check(device.tm_count(EscalationSlot) == 3, $sformatf("%0d escalation requests, expected 3", device.tm_count(EscalationSlot)));

    // While FATAL is set a software request ends at once and nothing is fetched.
    device.silent = 1'b0;
    device.forget_tasks();
    void'(model.expect_tm(0, TmFunctionLuReset, 0, 16'h0, ResponseDeviceLost));
    host.ring_slot(0, TmFunctionLuReset, 8'h00);
    wait_slot_idle(0);
    expect_slot(0, ResponseDeviceLost, "a doorbell while FATAL");
    regs.read(tb_host::sq_reg(0, QPointer), head);
    late_cmd = host.test_unit_ready(0, 8'h01, 32);
    host.submit(late_cmd);
    repeat (3000) @(negedge vif.clk);
    tb_log::check(late_cmd.times_sent == 0 && !late_cmd.completed, "a descriptor was fetched while FATAL was set");
    regs.expect_read(tb_host::sq_reg(0, QPointer), head, 32'h0FFF, "SQ0_HEAD while FATAL");
    tb_log::check(device.tm_count(0) == 0, "a software request reached the link while FATAL was set");
    regs.write(RegIntCause, CauseTm);

    // Recovery by clearing and setting CTRL.ENABLE. The later reads move
    // 40 KiB on the link, longer than the 16-tick timeout, so it is raised.
    regs.write(RegCmdTimeout, 32'd1024);
    regs.write(RegCtrl, 32'h0);
    regs.read(RegStatus, value);
    tb_log::check(!value[1], $sformatf("STATUS reads 0x%08x after CTRL.ENABLE was cleared, expected FATAL clear", value));
    host.enable();
    for (int i = 0; i < 4; i++) host.submit(host.read10(0, 8'(i), take_lba(2), 2, 32));
    finish_tm();
    tb_log::check(late_cmd.times_sent == 1, "the descriptor posted while FATAL was not sent after recovery");
  endtask

  // EXPIRIES IN ONE SWEEP
  task tm_expire_together();
    tb_cmd cmds[$];
    log_item_t logs[$];
    tm_setup();
    set_timers(256, 2, 64);
    device.silent = 1'b1;
    for (int i = 0; i < 6; i++) begin
      tb_cmd cmd = i % 2 == 0 ? host.read10(0, 8'(i % 3), take_lba(2), 2, 32) : host.test_unit_ready(0, 8'(i % 3), 32);
      cmd.expected_error = 8'h44;
      cmds.push_back(cmd);
      void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, cmd));
      logs.push_back('{code: 8'h44, tag: -1, source: SourceRecovery});
    end
    submit_held(cmds);
    foreach (cmds[i]) wait_completed(cmds[i], 40000);
    foreach (cmds[i]) tb_log::check(model.engine_answered(cmds[i]), $sformatf("%s was not aborted by escalation", cmds[i].describe()));
    wait_tm_entries();
    expect_logs(logs, "six command timeouts");
    device.silent = 1'b0;
    finish_tm();
  endtask

  // READ ERROR UNDER DATA OUT, NO ANSWER
  // The device never gets the rest of the write and never answers it, so
  // the command timer expires the tag and slot 7 aborts it while commands on
  // other LUNs complete. The read error stays the command's error code.
  task tm_dout_read_error_abort();
    localparam int unsigned Tick = 256;
    localparam int unsigned Timeout = 64;
    int unsigned error_offset = 8192 + 4000;
    tb_cmd victim;
    tb_cmd others[$];
    tb_dev_task victim_task;
    tb_dev_tm request;
    int unsigned last_count = 0;
    int unsigned quiet = 0;
    bit header_out = 1'b0;

    tm_setup();
    set_timers(Tick, Timeout, 1024);
    victim = host.write10(0, 8'h00, take_lba(16), 16, 48);
    victim.manual = 1'b1;
    victim.lenient_data = 1'b1;
    victim.any_transfer = 1'b1;
    victim.response_dropped = 1'b1;
    victim.expected_error = 8'h20;
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, victim));
    g_cfg.add_error(victim.address_of(error_offset), 1, 2'b10, 1'b1, 1'b0);
    host.submit(victim);
    others.push_back(host.read10(0, 8'h01, take_lba(8), 8, 40));
    others.push_back(host.write10(0, 8'h01, take_lba(8), 8, 40));
    others.push_back(host.read10(0, 8'h02, take_lba(3), 3, 0));
    foreach (others[i]) host.submit(others[i]);
    wait_task(victim, victim_task);
    device.push(device.make_rtt(victim_task, 32768));
    device.push(device.make_rtt(victim_task, 32768));

    // Data Out stops within the second segment
    while (quiet < 4000) begin
      @(negedge vif.clk);
      if (victim.data_out_log.size() != last_count) begin
        last_count = victim.data_out_log.size();
        quiet = 0;
      end else quiet++;
    end
    tb_log::check(victim.data_out_log.size() <= 2, $sformatf("%0d Data Out segments sent past a read error in segment 1", victim.data_out_log.size()));
    foreach (victim.data_out_log[i]) begin
      int unsigned offset = victim.data_out_log[i].word2();
      if (offset <= error_offset && error_offset < offset + victim.data_out_log[i].segment_length()) header_out = 1'b1;
    end
    foreach (others[i]) wait_completed(others[i]);

    // Expiry comes CMD_TIMEOUT to CMD_TIMEOUT + 2 ticks after allocation.
    wait_request(EscalationSlot, request, 0, Tick * (Timeout + 4) + WalkBound);
    tb_log::check(request != null && request.function_code == TmFunctionAbortTask && request.target_tag == victim_task.tag,
                  "slot 7 did not abort the write with a read error");
    wait_completed(victim);
    tb_log::check(model.engine_answered(victim), "the write with a read error was not aborted by escalation");
    wait_tm_entries();
    tb_log::info($sformatf("tm_dout_read_error_abort: %0d segments sent, error segment %s", victim.data_out_log.size(),
                           header_out ? "sent with zeros" : "not sent"));
    expect_log(8'h20, victim_task.tag, 1, 2, "a read error under Data Out");
    if (header_out) expect_log(8'h24, victim_task.tag, 1, 4, "the zero fill of a Data Out segment");
    expect_log(8'h44, victim_task.tag, -1, SourceRecovery, "the timeout of the write with a read error");
    g_cfg.error_ranges.delete();
    finish_tm();
  endtask

  // LARGEST TIMEOUT
  // CMD_TIMEOUT 32,767 ticks of 256 cycles is 8,388,352 cycles, so the run
  // is long by nature and the watchdog is raised to match.
  task tm_timeout_max();
    localparam longint unsigned Tick = 256;
    localparam longint unsigned Timeout = 32767;
    tb_cmd cmd;
    tb_dev_task task_state;
    tb_dev_tm request;
    realtime posted;
    realtime arrived;
    longint unsigned low;
    longint unsigned high;
    longint unsigned seen;
    longint unsigned seen_from_command;

    g_cfg.watchdog_cycles = 9_500_000;
    tm_setup();
    set_timers(Tick, Timeout, 1024);
    device.silent = 1'b1;
    cmd = host.test_unit_ready(0, 8'h00, 32);
    cmd.expected_error = 8'h44;
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, cmd));
    posted = $realtime;
    host.submit(cmd);
    wait_task(cmd, task_state);
    arrived = $realtime;
    wait_request(EscalationSlot, request, 0, Tick * (Timeout + 4));

    // Allocation lies between the doorbell and the Command's arrival, and
    // the walk and the request add at most the walk bound.
    seen = cycles_between(posted, $realtime);
    seen_from_command = cycles_between(arrived, $realtime);
    low = Tick * Timeout;
    high = Tick * (Timeout + 2) + WalkBound + 64;
    tb_log::info($sformatf("tm_timeout_max: escalation request %0d cycles after the doorbell and %0d after the Command, window %0d to %0d",
                           seen, seen_from_command, low, high));
    tb_log::check(seen >= low && seen_from_command <= high,
                  $sformatf("command timeout of %0d ticks fired %0d cycles after the doorbell, window %0d to %0d",
                            Timeout, seen, low, high));
    wait_completed(cmd);
    tb_log::check(model.engine_answered(cmd), "the expired command was not aborted");
    expect_log(8'h44, task_state.tag, -1, SourceRecovery, "the largest command timeout");
    device.silent = 1'b0;
    finish_tm();
  endtask

  // REJECT OF A SLOT REQUEST
  task tm_reject_slot();
    tb_cmd cmds[$];
    tb_dev_tm request;
    tm_setup();
    device.held_luns[0] = 1'b1;
    for (int i = 0; i < 8; i++) cmds.push_back(host.test_unit_ready(0, 8'h00, 48));
    submit_held(cmds);

    device.tm_policy[0] = TmAnswerReject;
    device.tm_policy[3] = TmAnswerReject;
    host.ring_slot(0, TmFunctionLuReset, 8'h00);
    void'(model.expect_tm(0, TmFunctionLuReset));
    wait_slot_idle(0);
    expect_slot(0, ResponseRejected, "a rejected Logical Unit Reset");
    host.ring_slot_for(3, TmFunctionAbortTask, cmds[3]);
    void'(model.expect_tm_for(3, TmFunctionAbortTask, cmds[3]));
    wait_slot_idle(3);
    expect_slot(3, ResponseRejected, "a rejected Abort Task");
    request = device.last_tm(3);
    tb_log::check(request != null && request.rejected(), "slot 3 request was not rejected by the device");
    wait_tm_entries();
    regs.expect_read(RegIntCause, CauseTm, 32'hF, "INT_CAUSE after two rejected requests");
    regs.write(RegIntCause, CauseTm);

    repeat (500) @(negedge vif.clk);
    foreach (cmds[i]) tb_log::check(!cmds[i].completed, $sformatf("%s completed by a Reject of a request", cmds[i].describe()));
    device.release_lun(8'h00);
    finish_tm();
    foreach (cmds[i]) tb_log::check(!model.engine_answered(cmds[i]), "a command was aborted by a rejected request");
    expect_log_empty("rejected requests");
  endtask

  // SOFTWARE REQUEST TIMEOUT
  task tm_software_slot_timeout();
    tb_cmd cmd;
    tb_dev_tm request;
    int unsigned waited;
    realtime arrival;

    tm_setup();
    set_timers(256, 0, 2);
    device.held_luns[0] = 1'b1;
    cmd = host.read10(0, 8'h00, take_lba(2), 2, 48);
    submit_held('{cmd});

    device.tm_policy[0] = TmAnswerNever;
    host.ring_slot(0, TmFunctionLuReset, 8'h00);
    void'(model.expect_tm(0, TmFunctionLuReset));
    wait_request(0, request);
    arrival = $realtime;
    wait_slot_idle(0, 4000);
    waited = cycles_between(arrival, $realtime);
    tb_log::info($sformatf("tm_software_slot_timeout: slot idle %0d cycles after its request, TM_TIMEOUT 2 ticks of 256", waited));
    tb_log::check(waited + 16 >= 2 * 256 && waited <= 4 * 256 + 64,
                  $sformatf("request timed out %0d cycles after it reached the link, window 512 to 1024", waited));
    expect_slot(0, ResponseTimedOut, "an unanswered request");
    expect_log(8'h42, 0, -1, SourceRecovery, "a request timeout");

    // The scope is released and the command runs to its own answer.
    repeat (300) @(negedge vif.clk);
    tb_log::check(!cmd.completed, "the command completed after its reset timed out");
    device.release_lun(8'h00);
    wait_completed(cmd);
    tb_log::check(!model.engine_answered(cmd), "the command was answered by a request that timed out");

    // The next request skips the number still held by the one that timed out.
    device.tm_policy[0] = TmAnswerComplete;
    host.ring_slot(0, TmFunctionLuReset, 8'h03);
    void'(model.expect_tm(0, TmFunctionLuReset));
    wait_slot_idle(0);
    expect_slot(0, TmServiceComplete, "a second request");
    finish_tm();
    expect_log_empty("a request timeout");
  endtask

  // ANSWER AFTER A TIMEOUT
  task tm_stale_answer_after_timeout();
    tb_cmd cmd;
    tb_dev_task task_state;
    tb_dev_tm abort_request;
    tb_dev_tm reset_request;
    bit [31:0] value;

    tm_setup();
    set_timers(256, 8, 2);
    device.held_luns[0] = 1'b1;
    device.tm_plans = '{TmAnswerNever, TmAnswerManual};
    cmd = host.test_unit_ready(0, 8'h00, 48);
    cmd.expected_error = 8'h44;
    submit_held('{cmd});
    task_state = device.find(cmd);
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, cmd, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionLuReset, cmd));
    wait_request(EscalationSlot, abort_request, 0, 20000);
    wait_request(EscalationSlot, reset_request, 1, 20000);

    // FUNCTION COMPLETE of the timed-out Abort Task is late traffic.
    device.answer_tm_late(abort_request, TmServiceComplete);
    expected_late++;
    wait_delivered();
    repeat (300) @(negedge vif.clk);
    regs.read(host.slot_reg(EscalationSlot, SlotStatus), value);
    tb_log::check(value[0], $sformatf("slot 7 TM_STATUS 0x%08x: the late Abort Task answer ended the reset", value));
    tb_log::check(!cmd.completed, "the late Abort Task answer completed the command");

    device.answer_tm(reset_request, TmAnswerComplete);
    wait_completed(cmd);
    tb_log::check(model.engine_answered(cmd), "the Logical Unit Reset did not abort the command");
    expect_logs('{'{code: 8'h44, tag: task_state.tag, source: SourceRecovery},
                  '{code: 8'h42, tag: EscalationSlot, source: SourceRecovery}}, "an escalation timeout");
    device.release_lun(8'h00);
    finish_tm();
    tb_log::check(device.tm_count(EscalationSlot) == 2, $sformatf("%0d escalation requests, expected 2", device.tm_count(EscalationSlot)));
  endtask

  // RESETS LEAVE QUERIES ALONE
  task tm_lu_reset_query();
    tb_cmd queries[$];
    tb_cmd scsi[$];
    tb_cmd cmds[$];
    tm_setup();
    device.held_luns[0] = 1'b1;
    queries.push_back(host.query(0, 8'h00, 8'h01, 64));
    queries.push_back(host.query(0, 8'h00, 8'h03, 64));
    scsi.push_back(host.test_unit_ready(0, 8'h00, 32));
    scsi.push_back(host.read10(0, 8'h00, take_lba(2), 2, 32));
    cmds = '{queries[0], scsi[0], queries[1], scsi[1]};
    submit_held(cmds);

    host.ring_slot(0, TmFunctionLuReset, 8'h00);
    void'(model.expect_tm(0, TmFunctionLuReset));
    wait_slot_idle(0);
    host.ring_slot(1, TmFunctionClearTaskSet, 8'h00);
    void'(model.expect_tm(1, TmFunctionClearTaskSet));
    wait_slot_idle(1);
    wait_completed(scsi[0]);
    wait_completed(scsi[1]);
    repeat (300) @(negedge vif.clk);
    foreach (queries[i]) tb_log::check(!queries[i].completed, "a Query completed by a reset of its LUN byte");
    device.release_lun(8'h00);
    finish_tm();
    foreach (scsi[i]) tb_log::check(model.engine_answered(scsi[i]), "a SCSI command escaped the reset");
    foreach (queries[i])
      tb_log::check(queries[i].answer != null && queries[i].answer.kind() == TypeQueryResponse && !model.engine_answered(queries[i]),
                    "a Query did not complete with its own Query Response");
    expect_log_empty("resets next to Queries");
  endtask

  // ABORT OF A COMMAND NOT YET SENT
  task tm_abort_queued_command();
    tb_cmd first;
    tb_cmd queued;
    tb_cmd unlisted;
    tb_dev_tm request;
    int unsigned polls = 0;

    tm_setup();

    // Held in the transmit builder behind a stalled Command
    g_cfg.tx_ready_percent = 0;
    repeat (4) @(negedge vif.clk);
    first = host.test_unit_ready(0, 8'h00, 32);
    queued = host.read10(0, 8'h01, take_lba(4), 4, 48);
    model.expect_engine_answer(queued, ResponseAborted);
    host.submit(first);
    host.submit(queued);
    while (host.sq_freed[0] != host.sq_posted[0] && polls < 200) begin
      host.read_sq_head(0);
      polls++;
    end
    repeat (600) @(negedge vif.clk);
    host.ring_slot_for(0, TmFunctionAbortTask, queued);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, queued));
    repeat (400) @(negedge vif.clk);
    g_cfg.tx_ready_percent = 100;
    wait_request(0, request, 0);
    tb_log::check(request.target == null, $sformatf("the device holds the aborted tag %0d", request.target_tag));
    wait_slot_idle(0);
    expect_slot(0, TmServiceComplete, "the abort of a queued command");
    wait_completed(queued);

    // Aborted while its scatter list read is outstanding
    g_cfg.read_latency = 1500;
    unlisted = host.write10(0, 8'h02, take_lba(4), 4, 48);
    model.expect_engine_answer(unlisted, ResponseAborted);
    host.submit(unlisted);
    polls = 0;
    while (host.sq_freed[0] != host.sq_posted[0] && polls < 2000) begin
      host.read_sq_head(0);
      polls++;
    end
    host.ring_slot_for(0, TmFunctionAbortTask, unlisted);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, unlisted));
    wait_slot_idle(0, 40000);
    expect_slot(0, TmServiceComplete, "the abort of a command waiting for its list");
    wait_completed(unlisted, 40000);
    g_cfg.read_latency = 150;

    // The freed tags are reused at once.
    for (int i = 0; i < 12; i++) host.submit(host.read10(0, 8'h01, take_lba(1), 1, 16));
    finish_tm();
    tb_log::check(queued.times_sent == 0 && unlisted.times_sent == 0, "an aborted command reached the device");
  endtask

  // RESPONSE DURING ESCALATION
  task tm_escalation_response_race();
    tb_cmd first;
    tb_cmd second;
    tb_dev_task first_task;
    tb_dev_task second_task;
    tb_dev_tm request;
    log_item_t logs[$];

    tm_setup();
    set_timers(256, 4, 2);
    device.held_luns[0] = 1'b1;
    device.held_luns[1] = 1'b1;

    // The Response goes ahead of FUNCTION COMPLETE, and the ladder ends.
    device.tm_plans = '{TmAnswerManual};
    first = host.test_unit_ready(0, 8'h00, 48);
    first.expected_error = 8'h44;
    submit_held('{first});
    first_task = device.find(first);
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, first));
    wait_request(EscalationSlot, request, 0, 20000);
    device.push(device.make_answer(first_task));
    device.answer_tm(request, TmAnswerComplete);
    wait_completed(first);
    repeat (3000) @(negedge vif.clk);
    tb_log::check(device.tm_count(EscalationSlot) == 1, "escalation went on after the command was answered");
    tb_log::check(!model.engine_answered(first), "the first command did not keep its own Response");

    // The Abort Task times out, the Response comes during the Logical Unit
    // Reset, which also times out, and no Target Reset follows.
    device.tm_plans = '{TmAnswerNever, TmAnswerNever};
    second = host.test_unit_ready(0, 8'h01, 48);
    second.expected_error = 8'h44;
    submit_held('{second});
    second_task = device.find(second);
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, second, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionLuReset, second, ResponseTimedOut));
    wait_request(EscalationSlot, request, 2, 20000);
    device.push(device.make_answer(second_task));
    wait_completed(second);
    wait_tm_entries();
    repeat (3000) @(negedge vif.clk);
    tb_log::check(device.tm_count(EscalationSlot) == 3, $sformatf("%0d escalation requests, expected 3 with no Target Reset",
                                                                  device.tm_count(EscalationSlot)));
    logs = '{'{code: 8'h44, tag: first_task.tag, source: SourceRecovery}, '{code: 8'h44, tag: second_task.tag, source: SourceRecovery},
             '{code: 8'h42, tag: EscalationSlot, source: SourceRecovery}, '{code: 8'h42, tag: EscalationSlot, source: SourceRecovery}};
    expect_logs(logs, "two escalations");
    device.release_lun(8'h00);
    device.release_lun(8'h01);
    finish_tm();
  endtask

  // TARGETS THAT ARE NOT FOUND
  task tm_abort_targets_query_tag();
    tb_cmd query_cmd;
    tb_cmd nop;
    tb_cmd scsi;
    tm_setup();
    device.held_luns[0] = 1'b1;
    query_cmd = host.query(0, 8'h00, 8'h02, 64);
    nop = host.nop_out(0, 8'h00, 0);
    scsi = host.test_unit_ready(0, 8'h00, 32);
    submit_held('{query_cmd, nop, scsi});

    host.ring_slot_for(0, TmFunctionAbortTask, query_cmd);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, query_cmd, ResponseNotFound));
    wait_slot_idle(0);
    expect_slot(0, ResponseNotFound, "an Abort Task naming a Query");
    host.ring_slot_for(1, TmFunctionQueryTask, nop);
    void'(model.expect_tm_for(1, TmFunctionQueryTask, nop, ResponseNotFound));
    wait_slot_idle(1);
    expect_slot(1, ResponseNotFound, "a Query Task naming a NOP OUT");
    host.ring_slot(2, TmFunctionAbortTask, 8'h00, 0, 16'h7777);
    void'(model.expect_tm(2, TmFunctionAbortTask, 0, 16'h7777, ResponseNotFound));
    wait_slot_idle(2);
    expect_slot(2, ResponseNotFound, "an Abort Task naming no command");
    host.ring_slot(3, TmFunctionAbortTask, 8'h00, 5, scsi.desc.command_id);
    void'(model.expect_tm(3, TmFunctionAbortTask, 5, scsi.desc.command_id, ResponseNotFound));
    wait_slot_idle(3);
    expect_slot(3, ResponseNotFound, "an Abort Task naming the wrong SQ");
    wait_tm_entries();
    tb_log::check(device.tm_count(-1) == 0, $sformatf("%0d requests reached the link for targets not found", device.tm_count(-1)));

    device.release_lun(8'h00);
    finish_tm();
    tb_log::check(!model.engine_answered(query_cmd) && !model.engine_answered(nop) && !model.engine_answered(scsi),
                  "a command was answered by a request that found nothing");
    expect_log_empty("requests that found nothing");
  endtask

  // QUERY TASK
  task tm_query_task();
    tb_cmd cmd;
    tm_setup();
    device.held_luns[0] = 1'b1;
    cmd = host.read10(0, 8'h00, take_lba(4), 4, 48);
    submit_held('{cmd});

    host.ring_slot_for(0, TmFunctionQueryTask, cmd);
    void'(model.expect_tm_for(0, TmFunctionQueryTask, cmd));
    wait_slot_idle(0);
    expect_slot(0, TmServiceSucceeded, "a Query Task for a held task");
    device.tm_policy[1] = TmAnswerFailed;
    host.ring_slot_for(1, TmFunctionQueryTask, cmd);
    void'(model.expect_tm_for(1, TmFunctionQueryTask, cmd));
    wait_slot_idle(1);
    expect_slot(1, TmServiceFailed, "a failed Query Task");
    device.tm_policy[2] = TmAnswerReject;
    host.ring_slot_for(2, TmFunctionQueryTask, cmd);
    void'(model.expect_tm_for(2, TmFunctionQueryTask, cmd));
    wait_slot_idle(2);
    expect_slot(2, ResponseRejected, "a rejected Query Task");
    wait_tm_entries();

    repeat (300) @(negedge vif.clk);
    tb_log::check(!cmd.completed, "a Query Task answered its target");
    device.release_lun(8'h00);
    finish_tm();
    tb_log::check(!model.engine_answered(cmd), "the Query Task target did not keep its own Response");
    expect_log_empty("Query Task");
  endtask

  // DOORBELL OF A BUSY SLOT
  task tm_slot_busy_doorbell();
    tb_dev_tm first;
    tb_dev_tm third;
    tm_setup();
    device.tm_policy[0] = TmAnswerManual;
    device.tm_policy[3] = TmAnswerManual;

    host.ring_slot(0, TmFunctionLuReset, 8'h00);
    regs.expect_read(host.slot_reg(0, SlotStatus), 32'h1, 32'h1, "TM_STATUS right after the doorbell");
    host.ring_slot(0, TmFunctionClearTaskSet, 8'h01);
    host.ring_slot(3, TmFunctionClearTaskSet, 8'h02);
    host.ring_slot(3, TmFunctionTargetReset, 8'h00);
    void'(model.expect_tm(0, TmFunctionLuReset));
    void'(model.expect_tm(3, TmFunctionClearTaskSet));
    expect_log(8'h41, 0, -1, SourceRegs, "a doorbell of busy slot 0");
    expect_log(8'h41, 3, -1, SourceRegs, "a doorbell of busy slot 3");
    regs.expect_read(host.slot_reg(0, SlotReq), {16'h0000, 8'h00, TmFunctionLuReset}, 32'h001F_FFFF, "TM_REQ of busy slot 0");

    wait_request(0, first);
    wait_request(3, third);
    repeat (500) @(negedge vif.clk);
    tb_log::check(device.tm_count(0) == 1 && device.tm_count(3) == 1,
                  $sformatf("%0d and %0d requests from slots 0 and 3, expected one each", device.tm_count(0), device.tm_count(3)));
    device.answer_tm(first, TmAnswerComplete);
    device.answer_tm(third, TmAnswerSucceeded);
    wait_slot_idle(0);
    wait_slot_idle(3);
    expect_slot(0, TmServiceComplete, "the first request");
    expect_slot(3, TmServiceSucceeded, "the first request");
    wait_tm_entries();
    regs.expect_read(RegIntCause, CauseError | CauseTm, 32'hF, "INT_CAUSE after refused doorbells");
    host.submit(host.test_unit_ready(0, 8'h00, 16));
    finish_tm();
  endtask

  // RANDOM TRAFFIC WITH ABORTS AND RESETS
  task tm_random();
    int unsigned requests = 0;
    bit [7:0] functions[$] = '{TmFunctionAbortTask, TmFunctionAbortTask, TmFunctionAbortTask, TmFunctionQueryTask,
                               TmFunctionLuReset, TmFunctionLuReset, TmFunctionClearTaskSet, TmFunctionTargetReset};
    g_cfg.watchdog_cycles = 4_000_000;
    g_cfg.set_backpressure(85, 10);
    g_cfg.latency_jitter = 40;
    tm_setup(rng.chance(50) ? 256 : rng.range(8, 40), 128, 3);
    log_count_unknown = 1'b1;
    device.first_delay_max = 2000;
    device.din_segment = 8 * rng.range(64, 1024);
    submitters = 3;
    for (int q = 0; q < 3; q++) begin
      automatic int sq = q;
      fork
        begin
          for (int i = 0; i < 30; i++) begin
            random_command(sq, 12);
            if (rng.chance(20)) repeat (rng.range(1, 500)) @(negedge vif.clk);
          end
          host.ring(sq);
          submitters--;
        end
      join_none
    end

    while ((submitters > 0 || model.live.num() > 4) && tb_log::errors == 0) begin
      bit [7:0] function_code = functions[rng.range(0, functions.size() - 1)];
      int slot = int'(rng.range(0, 6));
      repeat (rng.range(300, 2500)) @(negedge vif.clk);
      device.tm_policy[slot] = rng.chance(50) ? TmAnswerComplete : TmAnswerSucceeded;
      device.tm_delay = rng.range(1, 200);
      if (tb_model::targeted(function_code)) begin
        int candidates[$];
        tb_dev_task target;
        foreach (device.live[tag])
          if (!device.live[tag].answer_queued && !device.live[tag].cmd.manual && device.live[tag].cmd.desc.kind == KindScsi)
            candidates.push_back(tag);
        if (candidates.size() == 0) continue;
        target = device.live[candidates[rng.range(0, candidates.size() - 1)]];
        target.held = 1'b1;
        host.ring_slot_for(slot, function_code, target.cmd);
        void'(model.expect_tm_for(slot, function_code, target.cmd));
        wait_slot_idle(slot);
        wait_tm_entries(50000);
        target.held = 1'b0;
      end else begin
        bit [7:0] lun = function_code == TmFunctionTargetReset ? 8'h00 : 8'(rng.range(0, 7));
        host.ring_slot(slot, function_code, lun);
        void'(model.expect_tm(slot, function_code));
        wait_slot_idle(slot);
        wait_tm_entries(50000);
      end
      requests++;
    end
    finish_tm(1000000);
    drain_log();
    tb_log::info($sformatf("tm_random: %0d requests aborted %0d tasks", requests, device.tasks_aborted));
    tb_log::check(requests > 0 && device.tasks_aborted > 0, "no request aborted anything");
  endtask

  `include "tb_query_tests.svh"
  `include "tb_tm_race_tests.svh"
  `include "tb_stress_tests.svh"
  `include "tb_tm_cover_tests.svh"
  `include "tb_recovery_tests.svh"
endclass
