  // EVERY FUNCTION WITH EVERY OUTCOME
  // Targets of Abort Task and Query Task are TEST UNIT READY commands on
  // LUN 1, which the device holds without answering. The resets name LUN 5,
  // where nothing runs, except Target Reset, which also stops the held target.
  task tm_outcomes();
    bit [7:0] functions[5] = '{TmFunctionAbortTask, TmFunctionClearTaskSet, TmFunctionLuReset, TmFunctionTargetReset,
                               TmFunctionQueryTask};
    tm_policy_e answers[4] = '{TmAnswerComplete, TmAnswerSucceeded, TmAnswerFailed, TmAnswerReject};
    bit [7:0] answer_codes[4] = '{TmServiceComplete, TmServiceSucceeded, TmServiceFailed, ResponseRejected};
    tb_cmd target;
    tb_cmd lost[2];
    tb_dev_tm request;
    log_item_t logs[$];
    bit [31:0] value;

    tm_setup();
    set_timers(256, 0, 8);
    device.held_luns[1] = 1'b1;

    // Answers from the device
    foreach (answers[a]) begin
      foreach (functions[f]) begin
        int slot = f;
        int unsigned index = device.tm_count(slot);
        bit manual = functions[f] == TmFunctionQueryTask && answers[a] == TmAnswerComplete;
        device.tm_policy[slot] = manual ? TmAnswerManual : answers[a];
        if (tb_model::targeted(functions[f])) begin
          held_target(target);
          host.ring_slot_for(slot, functions[f], target);
          void'(model.expect_tm_for(slot, functions[f], target));
        end else begin
          host.ring_slot(slot, functions[f], functions[f] == TmFunctionTargetReset ? 8'h00 : 8'h05);
          void'(model.expect_tm(slot, functions[f]));
        end

        // The device would report a held task as found, so FUNCTION COMPLETE
        // of a Query Task is sent by hand.
        if (manual) begin
          wait_request(slot, request, index);
          request.answer = tb_upiu::make(TypeTmResponse, 8'h00, request.lun, request.request.tag());
          request.answer.bytes[16] = TmServiceComplete;
          device.push(request.answer);
        end
        wait_slot_idle(slot);
        expect_slot(slot, answer_codes[a], $sformatf("function 0x%02x answered by policy %s", functions[f], answers[a].name()));
        wait_tm_entries();
      end
    end

    // Nothing found. A request that ends without reaching the link may still
    // take a sequence number, which the device could not follow, so these
    // use slots that send nothing afterwards.
    for (int slot = 5; slot < 7; slot++) begin
      bit [7:0] function_code = slot == 5 ? TmFunctionAbortTask : TmFunctionQueryTask;
      host.ring_slot(slot, function_code, 8'h01, 0, 16'hBEEF);
      void'(model.expect_tm(slot, function_code, 0, 16'hBEEF, ResponseNotFound));
      wait_slot_idle(slot);
      expect_slot(slot, ResponseNotFound, $sformatf("function 0x%02x naming no command", function_code));
    end
    wait_tm_entries();

    // Timeouts, all five slots at once
    held_target(target);
    foreach (functions[f]) begin
      device.tm_policy[f] = TmAnswerNever;
      if (tb_model::targeted(functions[f])) begin
        host.ring_slot_for(f, functions[f], target);
        void'(model.expect_tm_for(f, functions[f], target, ResponseTimedOut));
      end else begin
        host.ring_slot(f, functions[f], functions[f] == TmFunctionTargetReset ? 8'h00 : 8'h05);
        void'(model.expect_tm(f, functions[f], 0, 16'h0, ResponseTimedOut));
      end
      logs.push_back('{code: 8'h42, tag: f, source: SourceRecovery});
    end
    foreach (functions[f]) begin
      wait_slot_idle(f, 40000);
      expect_slot(f, ResponseTimedOut, $sformatf("function 0x%02x never answered", functions[f]));
    end
    wait_tm_entries();
    expect_logs(logs, "five request timeouts");
    logs.delete();
    device.release_lun(8'h01);
    host.wait_idle(100000);

    // Device lost while all five slots wait. The software requests are rung
    // three ticks after the Target Reset step is sent, so each of them is
    // still waiting when that step times out.
    set_timers(256, 16, 8);
    device.silent = 1'b1;
    foreach (device.tm_policy[s]) device.tm_policy[s] = TmAnswerNever;
    foreach (lost[i]) begin
      lost[i] = host.test_unit_ready(0, 8'(2 + i), 48);
      model.expect_engine_answer(lost[i], ResponseDeviceLost);
      lost[i].expected_error = 8'h44;
      logs.push_back('{code: 8'h44, tag: -1, source: SourceRecovery});
    end
    submit_held('{lost[0], lost[1]});
    wait_request(EscalationSlot, request, 0, 20000);
    if (request.target == null) $fatal(1, "escalation aborts a tag the device never saw");
    void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, request.target, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionLuReset, request.target, ResponseTimedOut));
    void'(model.expect_tm_for(EscalationSlot, TmFunctionTargetReset, request.target, ResponseTimedOut));
    wait_request(EscalationSlot, request, 2, 40000);
    tb_log::check(request.function_code == TmFunctionTargetReset, $sformatf("third escalation step is %s", request.describe()));
    repeat (3 * 256) @(negedge vif.clk);
    foreach (functions[f]) begin
      tb_cmd named = f == 0 ? lost[0] : lost[1];
      if (tb_model::targeted(functions[f])) begin
        host.ring_slot_for(f, functions[f], named);
        void'(model.expect_tm_for(f, functions[f], named, ResponseDeviceLost));
      end else begin
        host.ring_slot(f, functions[f], 8'(2 + f % 2));
        void'(model.expect_tm(f, functions[f], 0, 16'h0, ResponseDeviceLost));
      end
    end
    wait_fatal(1'b1, 20000);
    foreach (functions[f]) begin
      wait_slot_idle(f);
      expect_slot(f, ResponseDeviceLost, $sformatf("function 0x%02x waiting when the device was lost", functions[f]));
    end
    foreach (lost[i]) wait_completed(lost[i], 20000);
    wait_tm_entries();
    repeat (3) logs.push_back('{code: 8'h42, tag: EscalationSlot, source: SourceRecovery});
    logs.push_back('{code: 8'h43, tag: -1, source: SourceRecovery});
    expect_logs(logs, "device lost");

    // Recovery by CTRL.ENABLE
    device.silent = 1'b0;
    device.forget_tasks();
    regs.write(RegCmdTimeout, 32'd0);
    regs.write(RegCtrl, 32'h0);
    regs.read(RegStatus, value);
    tb_log::check(!value[1], $sformatf("STATUS reads 0x%08x after CTRL.ENABLE was cleared, expected FATAL clear", value));
    host.enable();
    for (int i = 0; i < 2; i++) host.submit(host.read10(0, 8'(i), take_lba(2), 2, 32));
    finish_tm();
  endtask

  // A held TEST UNIT READY on LUN 1, reused while the device still holds it
  task held_target(inout tb_cmd target);
    if (target != null && device.find(target) != null) return;
    target = host.test_unit_ready(0, 8'h01, 16);
    submit_held('{target});
  endtask

  // ABORT TASK IN EACH PHASE OF ITS TARGET
  function bit in_phase(tb_cmd cmd, tb_cov_e phase);
    tb_dev_task task_state = device.find(cmd);
    case (phase)
      CovTmTargetQueued: return cmd.times_sent == 0 && !cmd.completed;
      CovTmTargetSent:
        return task_state != null && !task_state.answer_queued && task_state.sent == 0 && task_state.granted == 0;
      CovTmTargetMidData:
        return task_state != null && !task_state.answer_queued
               && (task_state.direction == DirRead ? task_state.sent > 0 && task_state.sent < task_state.transfer
                                                   : task_state.received > 0 && task_state.received < task_state.transfer);
      CovTmTargetGrantsHeld:
        return task_state != null && !task_state.answer_queued && task_state.direction == DirWrite
               && task_state.grant_end.size() > 0 && task_state.received == 0;
      CovTmTargetAnswered: return cmd.answer != null && !cmd.completed && device.delivered == device.pushed;
      default: return 1'b0;
    endcase
  endfunction

  // The phase must hold at the doorbell and still hold when the request
  // reaches the device, or when the slot ends for a target already answered.
  // The device answers by hand, because an automatic answer would end the
  // target's task before its phase is read.
  task abort_in_phase(tb_cmd cmd, tb_cov_e phase, string what, int slot = 0);
    tb_dev_tm request;
    int unsigned index = device.tm_count(slot);
    bit at_doorbell = in_phase(cmd, phase);
    bit at_meeting;
    tb_log::check(at_doorbell, $sformatf("%s was not %s at the doorbell", cmd.describe(), what));
    host.ring_slot_for(slot, TmFunctionAbortTask, cmd);
    if (phase == CovTmTargetAnswered) begin
      void'(model.expect_tm_for(slot, TmFunctionAbortTask, cmd, ResponseNotFound));
      wait_slot_idle(slot, 40000);
      at_meeting = in_phase(cmd, phase);
      expect_slot(slot, ResponseNotFound, $sformatf("an abort of a command %s", what));
    end else begin
      void'(model.expect_tm_for(slot, TmFunctionAbortTask, cmd));
      wait_request(slot, request, index, 40000);
      at_meeting = in_phase(cmd, phase);
      device.answer_tm(request, TmAnswerComplete);
      wait_slot_idle(slot, 40000);
      expect_slot(slot, TmServiceComplete, $sformatf("an abort of a command %s", what));
    end
    tb_log::check(at_meeting, $sformatf("%s left the state %s before the slot met it", cmd.describe(), what));
    if (at_doorbell && at_meeting) cover_event(phase);
  endtask

  task tm_abort_phases();
    tb_cmd cmd;
    tb_cmd first;
    tb_dev_task task_state;
    int unsigned polls = 0;

    tm_setup();
    host.setup_cq(1, 2, 1'b0);
    host.setup_sq(1, 1, 4);
    device.tm_policy[0] = TmAnswerManual;

    // Command sent, no data yet
    cmd = host.read10(0, 8'h00, take_lba(2), 2, 48);
    cmd.manual = 1'b1;
    host.submit(cmd);
    wait_task(cmd, task_state);
    abort_in_phase(cmd, CovTmTargetSent, "sent with no data moved");
    wait_completed(cmd);

    // A read with one Data In of four delivered
    cmd = host.read10(0, 8'h00, take_lba(4), 4, 48);
    cmd.manual = 1'b1;
    host.submit(cmd);
    wait_task(cmd, task_state);
    device.push(device.make_data_in(task_state, 4096));
    wait_delivered();
    abort_in_phase(cmd, CovTmTargetMidData, "part way through its data");
    wait_completed(cmd);

    // A write holding two grants whose data reads are slow
    cmd = host.write10(0, 8'h00, take_lba(4), 4, 48);
    cmd.manual = 1'b1;
    foreach (cmd.entries[e]) g_cfg.add_slow(cmd.entries[e].address, 64'(cmd.entries[e].length));
    host.submit(cmd);
    wait_task(cmd, task_state);
    device.push(device.make_rtt(task_state, 8192));
    device.push(device.make_rtt(task_state, 8192));
    wait_delivered();
    abort_in_phase(cmd, CovTmTargetGrantsHeld, "holding grants");
    wait_completed(cmd, 40000);
    g_cfg.slow_ranges.delete();

    // Answered while its entry waits behind a full CQ 1
    first = host.test_unit_ready(1, 8'h00, 16);
    host.submit(first);
    wait_entries(1, 1);
    cmd = host.test_unit_ready(1, 8'h00, 16);
    cmd.manual = 1'b1;
    host.submit(cmd);
    wait_task(cmd, task_state);
    device.push(device.make_answer(task_state));
    wait_delivered();
    // The request ends without reaching the link, so it has a slot of its own.
    abort_in_phase(cmd, CovTmTargetAnswered, "answered with its entry waiting", 1);
    fork
      host.serve(1);
    join_none
    wait_completed(cmd);

    // Allocated, its scatter list read still outstanding
    g_cfg.read_latency = 1500;
    cmd = host.write10(0, 8'h02, take_lba(4), 4, 48);
    model.expect_engine_answer(cmd, ResponseAborted);
    host.submit(cmd);
    while (host.sq_freed[0] != host.sq_posted[0] && polls < 2000) begin
      host.read_sq_head(0);
      polls++;
    end
    abort_in_phase(cmd, CovTmTargetQueued, "not yet sent");
    wait_completed(cmd, 40000);
    g_cfg.read_latency = 150;
    finish_tm();
    tb_log::check(cmd.times_sent == 0, "the command aborted before it was sent reached the device");
    expect_log_empty("aborts in each phase");
  endtask
