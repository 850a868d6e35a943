  // STRESS WITH 200 TAGS LIVE
  // Every SQ is kept full of short reads, writes and commands without data,
  // while aborts, Query Tasks and resets land on tags in every phase. The
  // device answers late, so most of the 256 tags stay live at once.
  typedef enum int {
    PhaseUnsent,                             // posted, no Command at the device yet
    PhaseWaiting,                            // sent, no data moving
    PhaseData,                               // part of its data moved
    PhaseGrants,                             // holds open grants
    PhaseResponse,                           // Response queued or on the link
    PhaseAnswered                            // Response delivered, entry not seen
  } stress_phase_e;

  localparam int StressPhases = 6;
  localparam int StressFunctions = 4;
  localparam int unsigned StressMinLive = 200;
  localparam int unsigned StressGrantTable = 32;
  localparam int unsigned StressLuns = 16;   // a reset stops about one tag in 16

  int unsigned stress_hits[StressFunctions][StressPhases];
  int unsigned stress_outcomes[string];
  bit stress_busy[EscalationSlot];
  tb_cmd stress_slow[$];                     // commands whose scatter list reads are slow
  tb_cmd stress_aborted[$];                  // targets of Abort Tasks that reached the device
  bit stress_running;

  static function int stress_index(bit [7:0] function_code);
    case (function_code)
      TmFunctionAbortTask: return 0;
      TmFunctionQueryTask: return 1;
      TmFunctionLuReset: return 2;
      default: return 3;
    endcase
  endfunction

  static function string stress_function_name(int index);
    string names[StressFunctions] = '{"Abort Task", "Query Task", "Logical Unit Reset", "Clear Task Set"};
    return names[index];
  endfunction

  static function string stress_phase_name(int phase);
    string names[StressPhases] = '{"unsent", "waiting", "mid-data", "grants held", "response in flight", "answered"};
    return names[phase];
  endfunction

  static function stress_phase_e task_phase(tb_dev_task task_state);
    int unsigned moved = task_state.direction == DirRead ? task_state.sent : task_state.received;
    if (task_state.answer_queued) return PhaseResponse;
    if (task_state.grant_end.size() > 0) return PhaseGrants;
    if (moved > 0 && moved < task_state.transfer) return PhaseData;
    return PhaseWaiting;
  endfunction

  function stress_phase_e command_phase(tb_cmd cmd);
    tb_dev_task task_state;
    if (cmd.times_sent == 0) return PhaseUnsent;
    task_state = device.find(cmd);
    if (task_state == null) return PhaseAnswered;
    return task_phase(task_state);
  endfunction

  // COMMANDS
  task stress_command(int sq, int unsigned read_percent);
    tb_cmd cmd;
    int unsigned pick = rng.range(0, 99);
    int unsigned blocks = rng.chance(70) ? rng.range(1, 8) : rng.range(9, 24);
    bit [7:0] lun = 8'(rng.range(0, StressLuns - 1));
    int unsigned response_length = rng.chance(50) ? rng.range(1, 96) : 0;
    if (pick < read_percent) cmd = host.read10(sq, lun, take_lba(blocks), blocks, response_length);
    else if (pick < 92) cmd = host.write10(sq, lun, take_lba(blocks), blocks, response_length);
    else cmd = host.test_unit_ready(sq, lun, response_length);

    pick = rng.range(0, 99);
    if (pick < 3) begin
      cmd.plan = PlanCheck;
      cmd.partial_bytes = rng.range(0, cmd.desc.expected_length);
    end else if (pick < 5) begin
      cmd.plan = PlanBusy;
    end

    // A slow scatter list keeps the tag allocated with its Command unsent.
    if (cmd.desc.scatter_count > 0 && rng.chance(6)) begin
      g_cfg.add_slow(cmd.desc.scatter_address, 64'(cmd.desc.scatter_count) * 64'(ScatterEntryBytes));
      stress_slow.push_back(cmd);
      tb_log::note($sformatf("host: slow scatter list for %s", cmd.describe()));
    end
    host.submit(cmd, rng.chance(70));
  endtask

  // TARGETS
  function tb_cmd stress_target(stress_phase_e wanted);
    tb_cmd candidates[$];
    if (wanted == PhaseUnsent) begin
      foreach (stress_slow[i])
        if (!stress_slow[i].completed && stress_slow[i].times_sent == 0) candidates.push_back(stress_slow[i]);
      if (candidates.size() == 0 || rng.chance(30))
        foreach (model.live[id]) if (model.live[id].times_sent == 0) candidates.push_back(model.live[id]);
    end else if (wanted == PhaseAnswered) begin
      foreach (model.live[id]) if (model.live[id].answer_delivered) candidates.push_back(model.live[id]);
    end else begin
      foreach (device.live[tag])
        if (device.live[tag].cmd.desc.kind == KindScsi && task_phase(device.live[tag]) == wanted)
          candidates.push_back(device.live[tag].cmd);
    end
    if (candidates.size() == 0) return null;
    return candidates[rng.range(0, candidates.size() - 1)];
  endfunction

  // Phases at the device are short for a Response, so the least hit phase
  // is chosen more often and a target in it is waited for.
  task stress_pick(output tb_cmd target);
    stress_phase_e wanted = stress_phase_e'(rng.range(0, StressPhases - 1));
    int least = -1;
    for (int phase = 0; phase < int'(PhaseAnswered); phase++) begin
      int unsigned hits = stress_hits[0][phase] + stress_hits[1][phase];
      if (least < 0 || hits < stress_hits[0][least] + stress_hits[1][least]) least = phase;
    end
    if (rng.chance(40)) wanted = stress_phase_e'(least);
    target = stress_target(wanted);
    for (int i = 0; i < 600 && target == null; i++) begin
      @(negedge vif.clk);
      target = stress_target(wanted);
    end
  endtask

  // REQUESTS
  function void count_hit(int index, stress_phase_e phase);
    stress_hits[index][int'(phase)] += 1;
  endfunction

  task stress_request(int slot, bit [7:0] function_code, tb_cmd target, bit [7:0] lun);
    tb_tm_expect item;
    int index = stress_index(function_code);
    int unsigned cycles = 0;
    string outcome;

    device.tm_policy[slot] = rng.chance(50) ? TmAnswerComplete : TmAnswerSucceeded;
    device.tm_named[slot] = target;
    if (target != null) begin
      item = model.expect_tm_for(slot, function_code, target);
      item.target = target;
      host.ring_slot_for(slot, function_code, target);
      item.rung_at = host.slot_rung_at[slot];
      count_hit(index, command_phase(target));
    end else begin
      item = model.expect_tm(slot, function_code);
      host.ring_slot(slot, function_code, lun);
      foreach (device.live[tag])
        if (device.live[tag].lun == lun && device.live[tag].cmd.desc.kind == KindScsi)
          count_hit(index, task_phase(device.live[tag]));
    end

    while (!item.seen && cycles < 200000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(item.seen, $sformatf("%s not posted within %0d cycles", item.describe(), cycles));
    if (item.seen) begin
      wait_slot_idle(slot);
      expect_slot(slot, 8'(item.result), "a stress request");
      if (function_code == TmFunctionAbortTask && item.request != null) stress_aborted.push_back(target);
      outcome = $sformatf("%s response 0x%02x", stress_function_name(index), 8'(item.result));
      if (!stress_outcomes.exists(outcome)) stress_outcomes[outcome] = 0;
      stress_outcomes[outcome]++;
    end
    device.tm_named[slot] = null;
    stress_busy[slot] = 1'b0;
  endtask

  // Requests start once the peak is reached, because a reset stops a dozen
  // tags or more at once.
  task stress_requests();
    while (device.most_live < StressMinLive && submitters > 0) @(negedge vif.clk);
    while (stress_running && tb_log::errors == 0) begin
      int slot = -1;
      int unsigned pick = rng.range(0, 99);
      bit [7:0] function_code = pick < 50 ? TmFunctionAbortTask : pick < 86 ? TmFunctionQueryTask
                                : pick < 93 ? TmFunctionLuReset : TmFunctionClearTaskSet;
      tb_cmd target = null;

      repeat (rng.range(100, 700)) @(negedge vif.clk);
      for (int s = 0; s < EscalationSlot; s++) if (!stress_busy[s] && (slot < 0 || rng.chance(30))) slot = s;
      if (slot < 0) continue;
      if (tb_model::targeted(function_code)) begin
        stress_pick(target);
        if (target == null) continue;
      end
      begin
        automatic int request_slot = slot;
        automatic bit [7:0] request_function = function_code;
        automatic tb_cmd request_target = target;
        automatic bit [7:0] lun = 8'(rng.range(0, StressLuns - 1));
        stress_busy[request_slot] = 1'b1;
        fork
          stress_request(request_slot, request_function, request_target, lun);
        join_none
      end
    end
  endtask

  // GRANT SQUEEZE
  // The transmit stream is nearly stopped for a while and Data In is cut
  // short, so RTTs outrun Data Out and the engine's grant table fills.
  task stress_squeeze();
    int unsigned segment = device.din_segment;
    while (device.most_live < StressMinLive && submitters > 0) @(negedge vif.clk);
    while (stress_running) begin
      repeat (rng.range(3000, 8000)) @(negedge vif.clk);
      if (!stress_running) break;
      g_cfg.tx_ready_percent = 5;
      device.din_segment = 256;
      repeat (rng.range(3000, 6000)) @(negedge vif.clk);
      g_cfg.tx_ready_percent = 80;
      device.din_segment = segment;
    end
  endtask

  // TEST
  task tm_stress();
    int unsigned per_queue = 20;
    int unsigned read_percent = rng.range(35, 55);
    bit [31:0] value;
    int unsigned reads = 0;

    g_cfg.watchdog_cycles = 6_000_000;
    g_cfg.set_backpressure(80, 15);
    g_cfg.latency_jitter = 120;
    g_cfg.slow_latency = 2500;
    regs.max_delay = 2;

    // Short transfers in many packets: 512-byte blocks, Data In of 1 to 2 KiB,
    // grants of 512 bytes to 2 KiB and 512-byte Data Out segments.
    device.block_bytes = 512;
    device.din_segment = 8 * rng.range(128, 256);
    device.grant_sizes = '{1024, 512, 2048, 512};
    device.first_delay_min = 4000;
    device.first_delay_max = 14000;
    device.packet_gap_max = 30;
    device.tm_delay = 40;

    check_reset_values();
    set_limits(256, 512, 4);
    for (int q = 0; q < 8; q++) host.setup_cq(q, 128, q % 2 == 1, q % 2 == 1 ? 4 : 1, q % 2 == 1 ? 8 : 0);
    for (int q = 0; q < MaxQueues; q++) host.setup_sq(q, q % 8, 16, rng.range(1, 4));
    host.set_tm_cq(0);
    host.enable();
    host.start_service();
    log_count_unknown = 1'b1;
    tb_log::info($sformatf("tm_stress: %0d%% reads, Data In segment %0d", read_percent, device.din_segment));

    submitters = MaxQueues;
    for (int q = 0; q < MaxQueues; q++) begin
      automatic int sq = q;
      fork
        begin
          for (int i = 0; i < int'(per_queue); i++) begin
            stress_command(sq, read_percent);
            if (i >= 8 && rng.chance(30)) repeat (rng.range(1, 600)) @(negedge vif.clk);
          end
          host.ring(sq);
          submitters--;
        end
      join_none
    end

    stress_running = 1'b1;
    fork
      stress_requests();
      stress_squeeze();
    join_none
    while (submitters > 0 || model.live.num() > 24) @(negedge vif.clk);
    stress_running = 1'b0;
    for (int s = 0; s < EscalationSlot; s++) while (stress_busy[s]) @(negedge vif.clk);
    finish_tm(2000000);

    // Only RTTs for aborting tags may be logged. An RTT behind a dropped one
    // fails the offset check first and logs 0x11.
    do begin
      regs.read(RegErrLog, value);
      reads++;
      if (value[31]) tb_log::check(value[7:0] inside {8'h11, 8'h18}, $sformatf("ERR_LOG holds 0x%08x, expected only codes 0x11 and 0x18", value));
    end while (value[31] && reads < 40);
    stress_report();
  endtask

  task stress_report();
    int unsigned requests = 0;
    int unsigned won = 0;
    tb_log::info($sformatf("tm_stress: commands %0d, peak live tags %0d, Data In %0d, RTT %0d, Data Out %0d, dropped unsent %0d, aborted at the device %0d",
                           host.submitted, device.most_live, device.data_in_packets, device.rtt_packets, device.data_out_packets,
                           device.commands_dropped, device.tasks_aborted));
    tb_log::info($sformatf("tm_stress: grants peak %0d on one tag, %0d across tags", device.most_grants_tag, device.most_grants));
    foreach (stress_aborted[i]) if (model.engine_answered(stress_aborted[i])) won++;
    tb_log::info($sformatf("tm_stress: Abort Task targets that reached the device: %0d ended with 0x81, %0d with their own answer",
                           won, stress_aborted.size() - won));
    foreach (stress_outcomes[outcome]) begin
      tb_log::info($sformatf("tm_stress: %s: %0d", outcome, stress_outcomes[outcome]));
      requests += stress_outcomes[outcome];
    end
    for (int f = 0; f < StressFunctions; f++) begin
      string line = $sformatf("tm_stress: tags hit by %s:", stress_function_name(f));
      for (int phase = 0; phase < StressPhases; phase++)
        line = {line, $sformatf(" %s %0d", stress_phase_name(phase), stress_hits[f][phase])};
      tb_log::info(line);
    end

    tb_log::check(device.most_live >= StressMinLive, $sformatf("peak of %0d live tags, expected at least %0d", device.most_live, StressMinLive));
    tb_log::check(device.most_grants_tag >= device.grant_limit,
                  $sformatf("peak of %0d grants on one tag, expected %0d", device.most_grants_tag, device.grant_limit));
    tb_log::check(device.most_grants >= StressGrantTable,
                  $sformatf("peak of %0d grants across tags, expected at least %0d", device.most_grants, StressGrantTable));
    for (int f = 0; f < StressFunctions; f++) begin
      int unsigned total = 0;
      for (int phase = 0; phase < StressPhases; phase++) total += stress_hits[f][phase];
      tb_log::check(total > 0, $sformatf("no tag was hit by %s", stress_function_name(f)));
    end
    for (int phase = 0; phase < StressPhases; phase++) begin
      if (phase == int'(PhaseWaiting) || phase == int'(PhaseAnswered)) continue;
      tb_log::check(stress_hits[0][phase] + stress_hits[1][phase] + stress_hits[2][phase] + stress_hits[3][phase] > 0,
                    $sformatf("no request hit a tag %s", stress_phase_name(phase)));
    end
    tb_log::check(requests > 0, "no task management request ran");
  endtask

  // ABORT OF A COMMAND WAITING FOR A SLOW LIST
  // Each round aborts a read or a write whose scatter list read takes 2,500
  // cycles. The device answers the request after a delay from the sweep, so
  // the answer lands before and after the list comes back.
  task tm_abort_slow_list();
    int unsigned delays[$] = '{10, 400, 1200, 1800, 2200, 2600, 3200};
    tm_setup(256, 64, 2);
    g_cfg.set_backpressure(80, 15);
    g_cfg.latency_jitter = 120;
    g_cfg.slow_latency = 2500;
    device.tm_policy[0] = TmAnswerComplete;
    for (int r = 0; r < 2 * delays.size(); r++) begin
      tb_cmd target = r % 2 == 0 ? host.write10(0, 8'h01, take_lba(4), 4, 48) : host.read10(0, 8'h01, take_lba(4), 4, 48);
      tb_cmd other = r % 2 == 0 ? host.read10(1, 8'h02, take_lba(2), 2, 48) : host.write10(1, 8'h02, take_lba(2), 2, 48);
      int unsigned polls = 0;
      tb_tm_expect item;
      g_cfg.add_slow(target.desc.scatter_address, 64'(target.desc.scatter_count) * 64'(ScatterEntryBytes));
      device.tm_delay = delays[r / 2];
      device.tm_named[0] = target;
      host.submit(target);
      while (host.sq_freed[0] != host.sq_posted[0] && polls < 200) begin
        host.read_sq_head(0);
        polls++;
      end
      repeat (100) @(negedge vif.clk);
      item = model.expect_tm_for(0, TmFunctionAbortTask, target);
      item.target = target;
      host.ring_slot_for(0, TmFunctionAbortTask, target);
      item.rung_at = host.slot_rung_at[0];
      wait_slot_idle(0);
      wait_tm_entries();
      tb_log::check(item.result == int'(TmServiceComplete),
                    $sformatf("round %0d: Abort Task of a write waiting for its list ended with 0x%02x", r, 8'(item.result)));
      device.tm_named[0] = null;

      // The tag is taken again while the old list read may still be out.
      host.submit(other);
      wait_completed(target, 20000);
      wait_completed(other, 40000);
      tb_log::check(target.times_sent == 0 && model.engine_answered(target), $sformatf("round %0d: the aborted write was sent", r));
    end
    finish_tm();
    expect_log_empty("aborts of writes waiting for their lists");
  endtask

  // ABORT OF A COMMAND QUEUED BEHIND SLOW LISTS
  // Four commands with slow scatter lists hold every release slot of the list
  // prefetch, so the target waits for its list read to start. The abort is
  // answered long before then, and the target must still end with 0x81 and
  // never reach the device.
  task tm_abort_list_queued();
    tm_setup(256, 64, 2);
    g_cfg.slow_latency = 2500;
    device.tm_policy[0] = TmAnswerComplete;
    device.tm_delay = 40;
    for (int r = 0; r < 2; r++) begin
      tb_cmd slow[$];
      tb_cmd target = r == 0 ? host.read10(0, 8'h01, take_lba(8), 8, 48) : host.write10(0, 8'h01, take_lba(8), 8, 48);
      int unsigned polls = 0;
      tb_tm_expect item;

      for (int i = 0; i < 4; i++) begin
        tb_cmd cmd = host.read10(1, 8'h02, take_lba(2), 2, 48);
        g_cfg.add_slow(cmd.desc.scatter_address, 64'(cmd.desc.scatter_count) * 64'(ScatterEntryBytes));
        slow.push_back(cmd);
        host.submit(cmd);
      end
      while (host.sq_freed[1] != host.sq_posted[1] && polls < 200) begin
        host.read_sq_head(1);
        polls++;
      end
      repeat (100) @(negedge vif.clk);

      model.expect_engine_answer(target, ResponseAborted);
      device.tm_named[0] = target;
      host.submit(target);
      polls = 0;
      while (host.sq_freed[0] != host.sq_posted[0] && polls < 200) begin
        host.read_sq_head(0);
        polls++;
      end
      repeat (100) @(negedge vif.clk);
      item = model.expect_tm_for(0, TmFunctionAbortTask, target);
      item.target = target;
      host.ring_slot_for(0, TmFunctionAbortTask, target);
      item.rung_at = host.slot_rung_at[0];
      wait_slot_idle(0);
      wait_tm_entries();
      expect_slot(0, TmServiceComplete, "the abort of a command queued behind slow lists");
      device.tm_named[0] = null;

      wait_completed(target, 20000);
      foreach (slow[i]) wait_completed(slow[i], 20000);
      tb_log::check(target.times_sent == 0 && model.engine_answered(target),
                    $sformatf("round %0d: the aborted command was sent", r));
    end
    finish_tm();
    expect_log_empty("aborts of commands queued behind slow lists");
  endtask
