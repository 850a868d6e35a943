  // DIRECTED SETUP AND WAITS
  task directed_setup(int unsigned tag_limit = 256, int unsigned segment = 8192, int unsigned grants = 4,
                      int unsigned cq_size = 16);
    check_reset_values();
    set_limits(tag_limit, segment, grants);
    host.setup_cq(0, cq_size, 1'b0);
    host.setup_sq(0, 0, 16);
    host.enable();
    host.start_service();
  endtask

  task wait_task(tb_cmd cmd, output tb_dev_task task_state, input int unsigned max_cycles = 100000);
    task_state = null;
    for (int unsigned i = 0; i < max_cycles && task_state == null; i++) begin
      @(negedge vif.clk);
      task_state = device.find(cmd);
    end
    if (task_state == null) begin
      tb_log::error($sformatf("%s never reached the device", cmd.describe()));
      $fatal(1, "command lost");
    end
  endtask

  // Waits until the link model has sent every packet queued so far, then
  // leaves the engine a few cycles to log what it saw.
  task wait_delivered(int unsigned max_cycles = 200000);
    int unsigned cycles = 0;
    while (device.delivered + device.cut != device.pushed && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(device.delivered + device.cut == device.pushed, $sformatf("%0d device packets still queued after %0d cycles",
                                                                            device.pushed - device.delivered - device.cut, max_cycles));
    repeat (30) @(negedge vif.clk);
  endtask

  task wait_received(tb_dev_task task_state, int unsigned bytes, int unsigned max_cycles = 200000);
    int unsigned cycles = 0;
    while (task_state.received < bytes && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(task_state.received >= bytes, $sformatf("tag %0d: %0d Data Out bytes after %0d cycles, expected %0d",
                                                          task_state.tag, task_state.received, max_cycles, bytes));
  endtask

  task wait_completed(tb_cmd cmd, int unsigned max_cycles = 200000);
    int unsigned cycles = 0;
    while (!cmd.completed && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(cmd.completed, $sformatf("%s not completed after %0d cycles", cmd.describe(), max_cycles));
  endtask

  // Pops one ERR_LOG entry. A negative tag, valid bit or source is not checked.
  task expect_log(bit [7:0] code, int tag, int tag_valid, int source, string what);
    bit [31:0] value;
    regs.read(RegErrLog, value);
    expected_log_errors++;
    tb_log::check(value[31] && value[7:0] == code && (tag < 0 || value[15:8] == 8'(tag))
                  && (tag_valid < 0 || value[16] == 1'(tag_valid)) && (source < 0 || value[19:17] == 3'(source)),
                  $sformatf("ERR_LOG after %s reads 0x%08x, expected code 0x%02x tag %0d tag valid %0d source %0d",
                            what, value, code, tag, tag_valid, source));
  endtask

  task expect_log_empty(string what);
    bit [31:0] value;
    regs.read(RegErrLog, value);
    tb_log::check(!value[31], $sformatf("ERR_LOG holds 0x%08x after %s, expected it empty", value, what));
  endtask

  function int unsigned open_on(int sq);
    int unsigned count = 0;
    foreach (model.live[id]) if (model.live[id].sq == sq) count++;
    return count;
  endfunction

  // GRANTS AND DATA IN BACK TO BACK
  task rtt_back_to_back();
    tb_cmd write_cmd;
    tb_cmd read_cmd;
    tb_dev_task write_task;
    tb_dev_task read_task;
    int unsigned din_sizes[$] = '{5, 4091, 8192, 20000};

    directed_setup(256, 8192, 3);
    write_cmd = host.write10(0, 8'h00, take_lba(16), 16, 48);
    write_cmd.manual = 1'b1;
    read_cmd = host.read10(0, 8'h01, take_lba(16), 16, 48);
    read_cmd.manual = 1'b1;
    host.submit(write_cmd);
    host.submit(read_cmd);
    wait_task(write_cmd, write_task);
    wait_task(read_cmd, read_task);

    // Three grants in a row, as many as GRANT_LIMIT allows, then the read's
    // Data In and Response with no gap between packets
    device.push(device.make_rtt(write_task, 8000));
    device.push(device.make_rtt(write_task, 1));
    device.push(device.make_rtt(write_task, 20000));
    foreach (din_sizes[i]) device.push(device.make_data_in(read_task, din_sizes[i]));
    device.push(device.make_data_in(read_task, 65536 - read_task.sent));
    device.push(device.make_answer(read_task));

    // Two more grants back to back once two of the first three are served
    wait_received(write_task, 8001);
    device.push(device.make_rtt(write_task, 30000));
    device.push(device.make_rtt(write_task, 7535));
    wait_received(write_task, 65536);
    device.push(device.make_answer(write_task));
    finish(300000);
    tb_log::check(device.rtt_packets == 5 && device.data_in_packets == 5,
                  $sformatf("%0d RTT and %0d Data In sent, expected 5 and 5", device.rtt_packets, device.data_in_packets));
  endtask

  // EARLY ANSWER ON A WRITE
  task write_early_answer();
    tb_cmd early;
    tb_dev_task early_task;
    tb_upiu again;
    int unsigned received_at_answer;
    int unsigned grant = 16384;

    // TAG_LIMIT 1 makes the commands after it reuse the tag.
    directed_setup(1, 8192, 4);
    g_cfg.tx_ready_percent = 25;
    void'($value$plusargs("TX_READY=%d", g_cfg.tx_ready_percent));
    void'($value$plusargs("GRANT=%d", grant));
    early = host.write10(0, 8'h02, take_lba(16), 16, 64);
    early.manual = 1'b1;
    early.plan = PlanCheck;
    early.partial_bytes = 0;
    early.any_transfer = 1'b1;
    host.submit(early);
    wait_task(early, early_task);

    repeat (3) device.push(device.make_rtt(early_task, grant));
    wait_received(early_task, 8192);
    received_at_answer = early_task.received;
    device.push(device.make_answer(early_task));
    wait_delivered();

    // A new grant, Data In on the write tag and a second Response are late.
    device.push(tb_device::stray(TypeRtt, early_task.lun, early_task.tag, early_task.granted, 16384));
    device.push(tb_device::stray(TypeDataIn, early_task.lun, early_task.tag, 0, 512));
    again = tb_device::stray(TypeResponse, early_task.lun, early_task.tag, 0, 0);
    again.set_status(ScsiGood);
    device.push(again);
    expected_late += 3;
    wait_delivered();
    wait_completed(early);
    tb_log::info($sformatf("write_early_answer: %0d of %0d granted bytes sent when the answer went out, %0d in all, %0d Data Out packets after it",
                           received_at_answer, early_task.granted, early_task.received, device.data_out_after_answer));
    tb_log::check(early.answer != null && early.answer.status() == ScsiCheckCondition, "early answer was not CHECK CONDITION");

    g_cfg.tx_ready_percent = 100;
    for (int i = 0; i < 4; i++) begin
      int unsigned blocks = rng.range(1, 12);
      host.submit(i % 2 == 0 ? host.write10(0, 8'h02, take_lba(blocks), blocks, 40) : host.read10(0, 8'h02, take_lba(blocks), blocks, 40));
    end
    finish(400000);
  endtask

  // DATA IN PAST THE LENGTH OR AT A SKIPPED OFFSET
  task din_bad_offset(bit past_length);
    tb_cmd read_cmd;
    tb_dev_task read_task;
    string what = past_length ? "a Data In past the expected length" : "a Data In at a skipped offset";

    directed_setup();
    read_cmd = host.read10(0, 8'h00, take_lba(4), 4, 64);
    read_cmd.manual = 1'b1;
    read_cmd.expected_error = past_length ? 8'h12 : 8'h11;
    host.submit(read_cmd);
    host.submit(host.write10(0, 8'h01, take_lba(6), 6, 32));
    host.submit(host.read10(0, 8'h01, take_lba(3), 3, 32));
    wait_task(read_cmd, read_task);

    device.push(device.make_data_in(read_task, past_length ? 8192 : 4096));
    if (past_length) device.push(tb_device::stray(TypeDataIn, read_task.lun, read_task.tag, 8192, 16384));
    else device.push(tb_device::stray(TypeDataIn, read_task.lun, read_task.tag, 8192, 4096));
    wait_delivered();
    expect_log(read_cmd.expected_error, read_task.tag, 1, 1, what);
    repeat (300) @(negedge vif.clk);
    tb_log::check(!read_cmd.completed, $sformatf("%s completed before its Response", read_cmd.describe()));

    // The dropped payload must not land, which the image check shows.
    read_cmd.expected_transfer = read_task.sent;
    device.push(device.make_answer(read_task));
    finish(200000);
    expect_log_empty(what);
  endtask

  // ANSWER OF THE WRONG KIND
  task answer_kind_mismatch();
    tb_cmd scsi;
    tb_cmd nop;
    tb_dev_task scsi_task;
    tb_dev_task nop_task;
    tb_upiu wrong;

    directed_setup();
    scsi = host.test_unit_ready(0, 8'h01, 48);
    scsi.manual = 1'b1;
    scsi.expected_error = 8'h16;
    nop = host.nop_out(0, 8'h00, 48);
    nop.manual = 1'b1;
    nop.expected_error = 8'h16;
    host.submit(scsi);
    wait_task(scsi, scsi_task);
    host.submit(nop);
    wait_task(nop, nop_task);

    device.push(tb_upiu::make(TypeNopIn, 8'h00, scsi_task.lun, scsi_task.tag));
    wait_delivered();
    expect_log(8'h16, scsi_task.tag, 1, 1, "a NOP IN for a SCSI command");
    wrong = tb_upiu::make(TypeResponse, 8'h00, nop_task.lun, nop_task.tag);
    wrong.set_status(ScsiBusy);
    device.push(wrong);
    wait_delivered();
    expect_log(8'h16, nop_task.tag, 1, 1, "a Response for a NOP OUT");
    repeat (300) @(negedge vif.clk);
    tb_log::check(!scsi.completed && !nop.completed, "a command completed on an answer of the wrong kind");

    device.push(device.make_answer(scsi_task));
    device.push(device.make_answer(nop_task));
    finish(100000);
    expect_log_empty("answers of the wrong kind");
  endtask

  // REJECT OF A TASK MANAGEMENT REQUEST
  // A Reject naming the Task Management Request type ends the slot, and the
  // command whose tag equals byte 3 is left alone.
  task reject_tm_request();
    tb_cmd victims[$];
    tb_dev_task victim_tasks[$];
    tb_upiu packet;
    bit [31:0] value;
    int unsigned polls = 0;

    directed_setup();
    host.set_tm_cq(0);
    for (int i = 0; i < 8; i++) begin
      tb_cmd cmd = host.test_unit_ready(0, 8'h00, 48);
      cmd.manual = 1'b1;
      victims.push_back(cmd);
      host.submit(cmd);
    end
    foreach (victims[i]) begin
      tb_dev_task task_state;
      wait_task(victims[i], task_state);
      victim_tasks.push_back(task_state);
    end

    // With every slot idle, a Reject of a request and a Task Management
    // Response are late traffic.
    packet = tb_upiu::make(TypeReject, 8'h00, 8'h00, victim_tasks[0].tag);
    packet.set_response(8'h01);
    packet.bytes[16] = TypeTmRequest;
    device.push(packet);
    packet = tb_upiu::make(TypeTmResponse, 8'h00, 8'h00, victim_tasks[1].tag);
    device.push(packet);
    expected_late += 2;
    wait_delivered();

    // A rejected Logical Unit Reset ends with outcome 3.
    device.tm_policy[0] = TmAnswerReject;
    void'(model.expect_tm(0, TmFunctionLuReset));
    host.ring_slot(0, TmFunctionLuReset, 8'h00);
    do begin
      regs.read(tb_host::slot_reg(0, SlotStatus), value);
      polls++;
    end while (value[0] && polls < 2000);
    tb_log::check(value[3:0] == 4'b0110, $sformatf("TM_STATUS of slot 0 reads 0x%08x after a Reject, expected outcome 3", value));
    tb_log::check(device.tm_count(0) == 1 && device.last_tm(0).rejected(), "the request was not rejected by the device");
    repeat (300) @(negedge vif.clk);
    foreach (victims[i]) tb_log::check(!victims[i].completed, $sformatf("a Reject of a request completed %s", victims[i].describe()));

    foreach (victim_tasks[i]) device.push(device.make_answer(victim_tasks[i]));
    finish(100000);
    expect_log_empty("Task Management traffic");
  endtask

  // FULL COMPLETION QUEUE
  task cq_full();
    bit [31:0] value;
    tb_cmd stuck[$];
    int unsigned cycles;

    check_reset_values();
    set_limits(6, 8192, 4);
    host.setup_cq(0, 4, 1'b0);
    host.setup_cq(1, 8, 1'b0);
    host.setup_sq(0, 0, 16);
    host.setup_sq(1, 1, 16);
    host.enable();
    fork
      host.serve(1);
    join_none

    // CQ 0 fills with three entries and two wait, while SQ 1 completes.
    for (int i = 0; i < 5; i++) host.submit(host.test_unit_ready(0, 8'h00, 16));
    for (int i = 0; i < 10; i++) host.submit(host.read10(1, 8'h01, take_lba(1), 1, 16));
    cycles = 0;
    while (open_on(1) > 0 && cycles < 200000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(open_on(1) == 0, $sformatf("%0d commands of SQ 1 open while CQ 0 is full", open_on(1)));
    repeat (500) @(negedge vif.clk);
    tb_log::check(host.waiting(0) == 3, $sformatf("full CQ 0 of 4 entries holds %0d", host.waiting(0)));
    regs.expect_read(tb_host::cq_reg(0, QPointer), {15'd0, 1'b1, 16'd3}, 32'h0001_0FFF, "CQ0_TAIL while full");

    // Waiting entries now hold every tag, so SQ 1 stalls too.
    for (int i = 0; i < 6; i++) host.submit(host.test_unit_ready(0, 8'h00, 16));
    repeat (2000) @(negedge vif.clk);
    for (int i = 0; i < 2; i++) begin
      tb_cmd cmd = host.test_unit_ready(1, 8'h01, 16);
      stuck.push_back(cmd);
      host.submit(cmd);
    end
    repeat (5000) @(negedge vif.clk);
    foreach (stuck[i]) tb_log::check(!stuck[i].completed, $sformatf("%s completed while every tag waits on CQ 0", stuck[i].describe()));
    tb_log::check(host.waiting(0) == 3, $sformatf("full CQ 0 of 4 entries holds %0d", host.waiting(0)));
    regs.read(RegStatus, value);
    tb_log::check(value[0] == 1'b0, "STATUS.IDLE set with entries waiting");

    // Software frees CQ 0, and everything drains.
    fork
      host.serve(0);
    join_none
    finish(400000);
  endtask

  // DOORBELLS AGAINST THE FETCHER
  task doorbell_race();
    directed_setup(256, 8192, 4);
    for (int i = 0; i < 48; i++) begin
      tb_cmd cmd = rng.chance(60) ? host.test_unit_ready(0, 8'h00, 0) : host.read10(0, 8'h00, take_lba(1), 1, 0);
      int unsigned repeats = rng.range(0, 8);
      int unsigned polls = 0;
      host.submit(cmd);

      // The same tail again while the fetcher reads the slot
      repeat (repeats) host.ring(0);
      while (host.sq_freed[0] != host.sq_posted[0] && polls < 2000) begin
        host.read_sq_head(0);
        polls++;
      end
      tb_log::check(host.sq_freed[0] == host.sq_posted[0], $sformatf("SQ 0 not drained after descriptor %0d", i));
      repeat (rng.range(0, 20)) @(negedge vif.clk);
    end
    finish(200000);
  endtask

  // DISABLE WHILE FETCHING
  task idle_disable();
    int unsigned delays[$] = '{1, 3, 6, 10, 16, 25, 40, 80};
    directed_setup(256, 8192, 4, 64);
    foreach (delays[r]) begin
      bit [31:0] value;
      int unsigned reads = 0;
      int unsigned completed_earlier = model.completions;
      longint unsigned first = host.sq_posted[0];
      longint unsigned fetched;
      int unsigned done;

      for (int i = 0; i < 8; i++) host.submit(host.read10(0, 8'h00, take_lba(2), 2, 0), i == 7);
      repeat (delays[r]) @(negedge vif.clk);
      regs.write(RegCtrl, 32'h0);

      // Polled from the first cycle after the write
      do begin
        regs.read(RegStatus, value, 1'b1);
        reads++;
      end while (!value[0] && reads < 20000);
      tb_log::check(value[0] == 1'b1, $sformatf("STATUS.IDLE not set %0d reads after CTRL.ENABLE was cleared", reads));

      // Every descriptor read into the engine has its entry by now.
      regs.read(tb_host::sq_reg(0, QPointer), value);
      fetched = host.unwrap(0, value[11:0], first) - first;
      done = model.completions + host.waiting(0) - completed_earlier;
      tb_log::check(64'(done) == fetched, $sformatf("IDLE rose with %0d entries written for %0d fetched descriptors (delay %0d)",
                                                    done, fetched, delays[r]));
      repeat (300) @(negedge vif.clk);
      tb_log::check(model.completions + host.waiting(0) - completed_earlier == done, "an entry was written while the engine was disabled and idle");
      tb_log::info($sformatf("idle_disable: delay %0d, %0d of 8 fetched, IDLE after %0d reads", delays[r], fetched, reads));
      regs.write(RegCtrl, 32'h1);
      host.wait_idle(200000);
    end
    finish(200000);
  endtask

  // READ ERROR UNDER A DATA OUT SEGMENT
  task dout_read_error();
    tb_cmd victim;
    tb_dev_task victim_task;
    int unsigned error_offset = 8192 + 4000;
    bit header_out = 1'b0;
    int unsigned last_count;
    int unsigned quiet;

    directed_setup(256, 8192, 4);
    victim = host.write10(0, 8'h00, take_lba(16), 16, 48);
    victim.manual = 1'b1;
    victim.lenient_data = 1'b1;
    victim.any_transfer = 1'b1;
    g_cfg.add_error(victim.address_of(error_offset), 1, 2'b10, 1'b1, 1'b0);
    host.submit(victim);
    host.submit(host.read10(0, 8'h01, take_lba(8), 8, 40));
    host.submit(host.write10(0, 8'h01, take_lba(8), 8, 40));
    host.submit(host.read10(0, 8'h02, take_lba(3), 3, 0));
    wait_task(victim, victim_task);
    device.push(device.make_rtt(victim_task, 32768));
    device.push(device.make_rtt(victim_task, 32768));

    // Data Out stops within the second segment, and the device then answers.
    last_count = 0;
    quiet = 0;
    while (quiet < 4000) begin
      @(negedge vif.clk);
      if (victim.data_out_log.size() != last_count) begin
        last_count = victim.data_out_log.size();
        quiet = 0;
      end else quiet++;
    end
    tb_log::check(victim.data_out_log.size() <= 2, $sformatf("%0d Data Out segments sent past a read error in segment 1", victim.data_out_log.size()));
    foreach (victim.data_out_log[i]) begin
      tb_upiu packet = victim.data_out_log[i];
      int unsigned offset = packet.word2();
      int unsigned length = packet.segment_length();
      int unsigned bad = 0;
      string first_bad = "";
      if (offset <= error_offset && error_offset < offset + length) header_out = 1'b1;
      for (int unsigned b = 0; b < length; b++) begin
        int unsigned position = offset + b;
        bit [7:0] value = packet.data(int'(b));
        bit [7:0] source = victim.write_data[position];
        bit wrong;
        if (position >= error_offset) wrong = value != 8'h00;
        else if (position + 256 <= error_offset) wrong = value != source;
        else wrong = value != source && value != 8'h00;
        if (wrong && bad == 0) first_bad = $sformatf(", first at offset %0d: 0x%02x, source 0x%02x", position, value, source);
        if (wrong) bad++;
      end
      tb_log::check(bad == 0, $sformatf("Data Out at offset %0d: %0d bytes neither the source data nor the zero fill after the error at %0d%s",
                                        offset, bad, error_offset, first_bad));
    end
    // The read error itself is the command's first error, and a zero fill is logged after it.
    victim.expected_error = 8'h20;
    victim.response_dropped = 1'b1;
    tb_log::info($sformatf("dout_read_error: %0d segments sent, error segment %s", victim.data_out_log.size(), header_out ? "sent with zeros" : "not sent"));

    device.push(device.make_answer(victim_task));
    wait_completed(victim);
    expect_log(8'h20, victim_task.tag, 1, 2, "a read error under Data Out");
    if (header_out) expect_log(8'h24, victim_task.tag, 1, 4, "the zero fill of a Data Out segment");
    finish(300000);
    g_cfg.error_ranges.delete();
  endtask

  // AXI ERRORS
  task axi_errors();
    tb_cmd cmd;
    bit [31:0] value;
    bit [31:0] halt_entry;
    int unsigned polls;
    tb_dev_task lost_task;

    check_reset_values();
    host.setup_cq(0, 16, 1'b0);
    host.setup_cq(2, 4, 1'b0);
    host.setup_sq(0, 0, 16);
    host.setup_sq(1, 0, 4);
    host.setup_sq(2, 2, 4);
    host.enable();
    host.start_service();

    // Write error on a read's data
    cmd = host.read10(0, 8'h00, take_lba(4), 4, 48);
    g_cfg.add_error(cmd.address_of(5000), 1, 2'b10, 1'b0, 1'b1);
    cmd.expected_error = 8'h20;
    cmd.skip_read_image = 1'b1;
    cmd.response_dropped = 1'b1;
    host.submit(cmd);
    wait_completed(cmd);
    expect_log(8'h20, -1, 1, -1, "a data write error");
    g_cfg.error_ranges.delete();

    // Descriptor read error halts SQ 1 until it is disabled.
    cmd = host.test_unit_ready(1, 8'h00, 0);
    g_cfg.add_error(host.sq_base[1], 64, 2'b10, 1'b1, 1'b0);
    host.submit(cmd);
    polls = 0;
    do begin
      regs.read(tb_host::sq_reg(1, QPointer), value);
      polls++;
    end while (!value[16] && polls < 500);
    tb_log::check(value[16] == 1'b1, $sformatf("SQ1_HEAD reads 0x%08x after a descriptor read error, expected HALTED", value));
    repeat (50) @(negedge vif.clk);
    // The tag field is checked after the other cases, so they still run.
    regs.read(RegErrLog, halt_entry);
    expected_log_errors++;
    tb_log::check(halt_entry[31] && halt_entry[7:0] == 8'h22 && !halt_entry[16],
                  $sformatf("ERR_LOG after a descriptor read error reads 0x%08x, expected code 0x22 without a tag", halt_entry));
    repeat (1000) @(negedge vif.clk);
    tb_log::check(!cmd.completed && cmd.times_sent == 0, "a descriptor that failed to read was sent or completed");
    model.live.delete(int'(cmd.desc.command_id));
    host.submitted--;
    g_cfg.error_ranges.delete();
    regs.write(tb_host::sq_reg(1, QCtrl), 32'h0001_0000);
    regs.expect_read(tb_host::sq_reg(1, QPointer), 32'h0, 32'h0001_0FFF, "SQ1_HEAD after disabling the halted queue");
    host.setup_sq(1, 0, 4);
    for (int i = 0; i < 3; i++) host.submit(host.test_unit_ready(1, 8'h00, 16));
    host.wait_idle(100000);

    // Completion entry write error: the entry is lost and the tag freed.
    cmd = host.test_unit_ready(2, 8'h00, 0);
    g_cfg.add_error(host.cq_base[2], 16, 2'b10, 1'b0, 1'b1);
    host.submit(cmd);
    wait_task(cmd, lost_task);
    polls = 0;
    while (cmd.answer == null && polls < 100000) begin
      @(negedge vif.clk);
      polls++;
    end
    repeat (1500) @(negedge vif.clk);

    // The entry belongs to a tagged command, so the log may name the tag or the CQ.
    regs.read(RegErrLog, value);
    expected_log_errors++;
    tb_log::check(value[31] && value[7:0] == 8'h23 && (value[16] ? value[15:8] == lost_task.tag : value[15:8] == 8'h22),
                  $sformatf("ERR_LOG after a completion entry write error reads 0x%08x, expected code 0x23 naming tag %0d or CQ 2",
                            value, lost_task.tag));
    tb_log::check(!cmd.completed && host.waiting(2) == 0, "an entry whose write failed reached CQ 2");
    model.live.delete(int'(cmd.desc.command_id));
    host.submitted--;
    regs.read(RegStatus, value);
    tb_log::check(value[0] == 1'b1, $sformatf("STATUS reads 0x%08x after a lost entry, expected IDLE with the tag freed", value));
    g_cfg.error_ranges.delete();
    regs.write(tb_host::sq_reg(2, QCtrl), 32'h0001_0200);
    regs.write(tb_host::cq_reg(2, QCtrl), 32'h0000_0100);
    host.sq_on[2] = 1'b0;
    host.cq_on[2] = 1'b0;

    for (int i = 0; i < 3; i++) host.submit(host.read10(0, 8'h01, take_lba(2), 2, 32));
    host.wait_idle(200000);

    // Scatter list read error
    cmd = host.read10(0, 8'h00, take_lba(2), 2, 48);
    g_cfg.add_error(cmd.desc.scatter_address, 64'(ScatterEntryBytes) * 64'(cmd.entries.size()), 2'b10, 1'b1, 1'b0);
    cmd.expected_error = 8'h21;
    cmd.data_dropped = 1'b1;
    cmd.response_dropped = 1'b1;
    host.submit(cmd);
    wait_completed(cmd);
    expect_log(8'h21, -1, 1, -1, "a scatter list read error");
    g_cfg.error_ranges.delete();

    finish(200000);
    expect_log_empty("the AXI errors");
    tb_log::check(halt_entry[15:8] == 8'd1, $sformatf("ERR_LOG entry 0x%08x of the descriptor read error on SQ 1 names queue %0d",
                                                     halt_entry, halt_entry[15:8]));
  endtask

  // MALFORMED PACKETS
  task malformed_packets();
    tb_cmd header_cut;
    tb_cmd long_packet;
    tb_cmd short_read;
    tb_cmd unknown_target;
    tb_dev_task header_task;
    tb_dev_task long_task;
    tb_dev_task read_task;
    tb_dev_task unknown_task;
    tb_upiu packet;
    bit [7:0] payload[$];

    directed_setup();
    header_cut = host.test_unit_ready(0, 8'h00, 0);
    header_cut.manual = 1'b1;
    header_cut.allowed_errors = '{8'h00, 8'h15};
    long_packet = host.test_unit_ready(0, 8'h01, 0);
    long_packet.manual = 1'b1;
    long_packet.expected_error = 8'h15;
    short_read = host.read10(0, 8'h02, take_lba(2), 2, 48);
    short_read.manual = 1'b1;
    short_read.expected_error = 8'h15;
    unknown_target = host.test_unit_ready(0, 8'h03, 48);
    unknown_target.manual = 1'b1;
    host.submit(header_cut);
    host.submit(long_packet);
    host.submit(short_read);
    host.submit(unknown_target);
    wait_task(header_cut, header_task);
    wait_task(long_packet, long_task);
    wait_task(short_read, read_task);
    wait_task(unknown_target, unknown_task);

    // Header cut short after 20 bytes
    packet = tb_upiu::make(TypeResponse, 8'h00, header_task.lun, header_task.tag);
    packet.bytes = packet.bytes[0:19];
    device.push(packet);
    device.push(device.make_answer(header_task));
    wait_delivered();
    expect_log(8'h15, header_task.tag, -1, 1, "a header cut short");

    // Data In cut short: host bytes past the cut keep their values and the offset moves on
    packet = device.make_data_in(read_task, 4096);
    packet.bytes = packet.bytes[0:HeaderBytes+1000-1];
    for (int i = 1000; i < 4096; i++) short_read.read_data[i] = tb_mem::background(short_read.address_of(i));
    device.push(packet);
    device.push(device.make_data_in(read_task, 4096));
    device.push(device.make_answer(read_task));
    wait_delivered();
    expect_log(8'h15, read_task.tag, -1, 1, "a Data In cut short");

    // Unknown types, one with a data segment
    device.push(tb_upiu::make(8'h15, 8'h00, unknown_task.lun, unknown_task.tag));
    device.push(tb_upiu::make(8'hA1, 8'h00, unknown_task.lun, unknown_task.tag));
    packet = tb_upiu::make(8'h3E, 8'h00, unknown_task.lun, unknown_task.tag);
    for (int i = 0; i < 40; i++) payload.push_back(8'(i));
    packet.set_data(payload);
    device.push(packet);
    device.push(device.make_answer(unknown_task));
    wait_delivered();
    for (int i = 0; i < 3; i++) expect_log(8'h17, -1, -1, 1, "an unknown transaction type");

    // Running past its declared length
    packet = tb_device::stray(TypeDataIn, long_task.lun, long_task.tag, 0, 64);
    packet.set32(8, 32'd16);
    device.push(packet);
    device.push(device.make_answer(long_task));
    wait_delivered();
    expect_log(8'h15, long_task.tag, -1, 1, "a packet running past its length");
    finish(200000);
    expect_log_empty("malformed packets");
  endtask

  // LATE TRAFFIC
  task late_traffic();
    tb_cmd tur_cmd;
    tb_cmd read_cmd;
    tb_cmd write_cmd;
    tb_dev_task tur_task;
    tb_dev_task read_task;
    tb_dev_task write_task;
    tb_upiu packet;
    bit [7:0] free_tag;
    bit [7:0] kinds[$] = '{TypeDataIn, TypeRtt, TypeResponse, TypeNopIn, TypeQueryResponse, TypeReject};

    directed_setup();
    tur_cmd = host.test_unit_ready(0, 8'h00, 40);
    tur_cmd.manual = 1'b1;
    read_cmd = host.read10(0, 8'h01, take_lba(1), 1, 40);
    read_cmd.manual = 1'b1;
    write_cmd = host.write10(0, 8'h02, take_lba(1), 1, 40);
    write_cmd.manual = 1'b1;
    host.submit(tur_cmd);
    host.submit(read_cmd);
    host.submit(write_cmd);
    wait_task(tur_cmd, tur_task);
    wait_task(read_cmd, read_task);
    wait_task(write_cmd, write_task);

    // Right behind each answer
    device.push(device.make_data_in(read_task, 4096));
    device.push(device.make_answer(read_task));
    device.push(tb_device::stray(TypeDataIn, read_task.lun, read_task.tag, 4096, 512));
    device.push(device.make_answer(tur_task));
    device.push(tb_device::stray(TypeResponse, tur_task.lun, tur_task.tag, 0, 0));
    device.push(device.make_rtt(write_task, 4096));
    wait_received(write_task, 4096);
    device.push(device.make_answer(write_task));
    device.push(tb_device::stray(TypeRtt, write_task.lun, write_task.tag, 4096, 4096));
    expected_late += 3;
    wait_delivered();
    wait_completed(tur_cmd);
    wait_completed(read_cmd);
    wait_completed(write_cmd);

    // After the completions
    device.push(tb_device::stray(TypeDataIn, read_task.lun, read_task.tag, 0, 512));
    device.push(tb_device::stray(TypeRtt, write_task.lun, write_task.tag, 0, 4096));
    device.push(tb_device::stray(TypeResponse, tur_task.lun, tur_task.tag, 0, 0));
    expected_late += 3;

    // Tags that were never live
    free_tag = 8'd200;
    foreach (kinds[i]) begin
      while (free_tag == tur_task.tag || free_tag == read_task.tag || free_tag == write_task.tag) free_tag++;
      packet = tb_device::stray(kinds[i], 8'h00, free_tag, 0, kinds[i] == TypeDataIn ? 64 : kinds[i] == TypeRtt ? 4096 : 0);
      if (kinds[i] == TypeReject) packet.bytes[16] = TypeCommand;
      device.push(packet);
      free_tag++;
    end
    expected_late += kinds.size();
    wait_delivered();
    finish(100000);
    expect_log_empty("late traffic");
  endtask

  // INTERRUPTS
  task wait_irq(int cq, bit level, int unsigned max_cycles, string what);
    int unsigned cycles = 0;
    while (vif.irq[cq] !== level && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(vif.irq[cq] === level, $sformatf("interrupt of CQ %0d not %0d within %0d cycles %s", cq, level, max_cycles, what));
  endtask

  task hold_irq(int cq, bit level, int unsigned cycles, string what);
    bit ok = 1'b1;
    for (int unsigned i = 0; i < cycles && ok; i++) begin
      @(negedge vif.clk);
      if (vif.irq[cq] !== level) ok = 1'b0;
    end
    tb_log::check(ok, $sformatf("interrupt of CQ %0d left %0d %s", cq, level, what));
  endtask

  task wait_entries(int cq, int unsigned count, int unsigned max_cycles = 50000);
    int unsigned cycles = 0;
    while (host.waiting(cq) < count && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(host.waiting(cq) == count, $sformatf("CQ %0d holds %0d entries, expected %0d", cq, host.waiting(cq), count));
  endtask

  task take_entries(int cq);
    void'(host.consume(cq));
    regs.write(tb_host::cq_reg(cq, QDoorbell), host.cq_head[cq]);
  endtask

  task interrupts();
    check_reset_values();
    host.setup_cq(0, 8, 1'b1, 1);
    host.setup_cq(1, 8, 1'b1, 4);
    host.setup_cq(2, 8, 1'b1, 255, 4);
    host.setup_cq(3, 8, 1'b0, 1);
    for (int q = 0; q < 4; q++) host.setup_sq(q, q, 8);
    host.enable();

    // COUNT 1, cleared by the head doorbell
    host.submit(host.test_unit_ready(0, 8'h00, 0));
    wait_entries(0, 1);
    wait_irq(0, 1'b1, 100, "after one entry with COUNT 1");
    hold_irq(0, 1'b1, 100, "before the head doorbell");
    take_entries(0);
    wait_irq(0, 1'b0, 10, "after the head doorbell");
    hold_irq(0, 1'b0, 200, "with no new entry");

    // COUNT 4
    for (int i = 0; i < 3; i++) host.submit(host.test_unit_ready(1, 8'h00, 0));
    wait_entries(1, 3);
    hold_irq(1, 1'b0, 300, "with three entries and COUNT 4");
    host.submit(host.test_unit_ready(1, 8'h00, 0));
    wait_entries(1, 4);
    wait_irq(1, 1'b1, 100, "after the fourth entry with COUNT 4");
    take_entries(1);
    wait_irq(1, 1'b0, 10, "after the head doorbell");

    // TIMER of 4 units (64 cycles) with a count that is never reached
    host.submit(host.test_unit_ready(2, 8'h00, 0));
    wait_entries(2, 1);
    hold_irq(2, 1'b0, 48, "within 48 cycles of the entry with TIMER 4");
    wait_irq(2, 1'b1, 100, "after TIMER 4 ran out");
    take_entries(2);
    wait_irq(2, 1'b0, 10, "after the head doorbell");
    hold_irq(2, 1'b0, 200, "with no new entry and the timer cleared");

    // IRQ_ENABLE clear: the count is reached but irq_o stays low until it is set.
    host.submit(host.test_unit_ready(3, 8'h00, 0));
    wait_entries(3, 1);
    hold_irq(3, 1'b0, 200, "with IRQ_ENABLE clear");
    g_irq_allowed[3] = 1'b1;
    host.cq_irq[3] = 1'b1;
    regs.write(tb_host::cq_reg(3, QCtrl), 32'h0000_0103);
    wait_irq(3, 1'b1, 20, "once IRQ_ENABLE is set on a CQ whose count was reached");
    take_entries(3);
    wait_irq(3, 1'b0, 10, "after the head doorbell");
    finish(20000);
  endtask

  // CQ_TAIL READ AT A WRAP
  // A CQ of three entries wraps every few entries while CQ_TAIL is read back
  // to back. Each read returns the tail and phase of some count of entries
  // acknowledged around the read. Entries are counted when the memory model
  // takes them, a cycle before the engine sees their response, and the
  // register may follow the acknowledgements a few cycles late, so the count
  // Lag cycles before a read starts is taken as the lowest it can hold.
  task cq_tail_read_wrap();
    localparam int unsigned Size = 3;
    localparam int unsigned Lag = 6;
    localparam int unsigned Commands = 1500;
    int unsigned written[$];                 // entries taken by memory, per cycle
    int unsigned count = 0;
    int unsigned index = 0;
    bit phase = 1'b1;
    int unsigned reads = 0;
    int unsigned zero_reads = 0;
    bit posting = 1'b1;

    check_reset_values();
    host.setup_cq(0, Size, 1'b0);
    host.setup_sq(0, 0, 64);
    host.enable();
    host.poll_max = 2;
    device.first_delay_min = 0;
    device.first_delay_max = 2;
    host.start_service();
    fork
      begin
        for (int i = 0; i < int'(Commands); i++) host.submit(host.test_unit_ready(0, 8'h00, 0), i % 4 == 3 || i == int'(Commands) - 1);
        host.wait_idle(400000);
        posting = 1'b0;
      end
      while (posting) begin
        @(negedge vif.clk);
        while ((g_mem.read8(host.cq_base[0] + 64'(index) * 64'(CplBytes) + 64'd3) & 8'h01) == 8'(phase)) begin
          count++;
          index = (index + 1) % Size;
          if (index == 0) phase = !phase;
        end
        written.push_back(count);
      end
    join_none

    while (written.size() <= Lag) @(negedge vif.clk);
    while (posting) begin
      int unsigned low = written[written.size() - 1 - Lag];
      int unsigned high;
      bit [31:0] value;
      bit found = 1'b0;
      regs.read(tb_host::cq_reg(0, QPointer), value, 1'b1);
      high = count;
      for (int unsigned n = low; n <= high; n++)
        if (value[11:0] == 12'(n % Size) && value[16] == !1'((n / Size) % 2)) found = 1'b1;
      reads++;
      if (value[11:0] == 12'd0) zero_reads++;
      tb_log::check(found, $sformatf("CQ_TAIL read %0d returned 0x%08x while %0d to %0d entries of a %0d-entry CQ were acknowledged (tail %0d phase %0d to tail %0d phase %0d)",
                                     reads, value, low, high, Size, low % Size, !((low / Size) % 2), high % Size,
                                     !((high / Size) % 2)));
    end
    tb_log::info($sformatf("cq_tail_read_wrap: %0d reads, %0d of them at tail 0, %0d entries", reads, zero_reads, count));
    tb_log::check(reads > 2000 && count / Size > 400, $sformatf("only %0d reads over %0d wraps", reads, count / Size));
    finish(100000);
  endtask

  // ENTRY WRITE FROM BEFORE TWO DISABLES
  // The entry write of a command is issued to CQ 0, and the CQ is disabled
  // and enabled twice before its response. It must not move the tail, count
  // for COUNT 1 or, when it fails, stop the CQ in its new enable. The second
  // round gives that write an error response.
  task cq_reenable_stale_write();
    tb_perf_monitor monitor = watch_ports();
    localparam int unsigned Size = 16;

    check_reset_values();
    host.setup_cq(0, Size, 1'b1, 1, 0);
    host.setup_sq(0, 0, 64);
    host.enable();
    device.first_delay_min = 0;
    device.first_delay_max = 2;

    for (int round = 0; round < 2; round++) begin
      tb_cmd stale = host.test_unit_ready(0, 8'h00, 0);
      tb_cmd next = host.test_unit_ready(0, 8'h01, 0);
      longint unsigned slot = host.cq_base[0] + 64'(host.cq_head[0]) * 64'(CplBytes);
      bit raised = 1'b0;

      monitor.watch_low = host.cq_base[0];
      monitor.watch_high = host.cq_base[0] + 64'(Size) * 64'(CplBytes);
      monitor.watch_aw_cycle = 0;
      if (round == 1) g_cfg.add_error(slot, CplBytes, 2'b10, 1'b0, 1'b1);
      host.submit(stale);
      while (monitor.watch_aw_cycle == 0) @(negedge vif.clk);
      repeat (2) begin
        regs.write(tb_host::cq_reg(0, QCtrl), 32'h0000_0102);
        regs.write(tb_host::cq_reg(0, QCtrl), 32'h0000_0103);
      end
      for (int i = 0; i < int'(g_cfg.write_latency) + 50; i++) begin
        @(negedge vif.clk);
        if (vif.irq[0] === 1'b1) raised = 1'b1;
      end
      regs.expect_read(tb_host::cq_reg(0, QPointer), 32'h0001_0000, 32'h0001_0FFF,
                       $sformatf("CQ0_TAIL in round %0d after an entry write issued two enables earlier", round));
      tb_log::check(!raised, $sformatf("interrupt of CQ 0 rose with COUNT 1 and no entry written since it was enabled (round %0d)", round));

      // The write from the old enable still lands in the old slot, or is
      // lost and logged, and the new enable starts empty.
      if (round == 0) begin
        void'(host.consume(0));
      end else begin
        expect_log(8'h23, -1, 1, 3, "an entry write error two enables back");
        model.live.delete(int'(stale.desc.command_id));
        g_mem.revoke(stale.serial);
        host.submitted--;
        g_cfg.error_ranges.delete();
      end
      for (int i = 0; i < int'(Size * CplBytes); i++) g_mem.write8(host.cq_base[0] + 64'(i), 8'h00);
      host.cq_head[0] = 0;
      host.cq_phase[0] = 1'b1;

      host.submit(next);
      wait_entries(0, 1, 20000);
      take_entries(0);
      tb_log::check(next.completed, $sformatf("%s did not complete into slot 0 of the new enable (round %0d)", next.describe(), round));
    end
    g_perf_monitor = null;
    finish(20000);
  endtask

  `include "tb_path_tests.svh"
