class tb_tests;
  virtual tb_ctl_if vif;
  tb_rng rng;
  tb_axil_drv regs;
  tb_device device;
  tb_model model;
  tb_host host;
  int unsigned next_lba = 64;
  int unsigned expected_log_errors;
  int unsigned expected_late;
  bit log_count_unknown;                     // the error count is not part of the test
  int unsigned submitters;

  function new(virtual tb_ctl_if vif, longint unsigned seed);
    tb_rng streams[5];
    this.vif = vif;
    foreach (streams[i]) streams[i] = new(seed, i + 1);
    rng = streams[0];
    g_mem = new(streams[1]);
    g_device = new(streams[2]);
    regs = new(vif, streams[3]);
    device = g_device;
    model = new(g_mem);
    host = new(vif, regs, g_mem, device, model, streams[4]);
  endfunction

  virtual task run(string name);
    case (name)
      "read_96k": read_96k();
      "write_64k": write_64k();
      "tur": tur();
      "rw_one_queue": rw_one_queue();
      "rw_random": rw_random();
      "check_condition": check_condition();
      "reset_mid_traffic": reset_mid_traffic();
      "tag_limit_one": tag_limit_one();
      "descriptor_checks": descriptor_checks();
      "rtt_back_to_back": rtt_back_to_back();
      "write_early_answer": write_early_answer();
      "din_past_length": din_bad_offset(1'b1);
      "din_skipped_offset": din_bad_offset(1'b0);
      "answer_kind_mismatch": answer_kind_mismatch();
      "reject_tm_request": reject_tm_request();
      "cq_full": cq_full();
      "doorbell_race": doorbell_race();
      "idle_disable": idle_disable();
      "dout_read_error": dout_read_error();
      "axi_errors": axi_errors();
      "malformed_packets": malformed_packets();
      "late_traffic": late_traffic();
      "interrupts": interrupts();
      "cq_tail_read_wrap": cq_tail_read_wrap();
      "cq_reenable_stale_write": cq_reenable_stale_write();
      default: begin
        bit found;
        run_path(name, found);
        if (!found) run_cover(name, found);
        if (!found) run_reg(name, found);
        if (!found) run_link_reset(name, found);
        if (!found) tb_log::error($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  function void report_open();
    tb_log::info($sformatf("%0d commands open, %0d tags live at the device, %0d packets queued",
                           model.live.num(), device.live.num(), device.out_q.size()));
    foreach (model.live[id]) tb_log::info($sformatf("  open: %s, %0d Data Out bytes, answered %0d",
                                                     model.live[id].describe(), model.live[id].data_out_bytes,
                                                     model.live[id].answer != null));
    foreach (device.live[tag]) tb_log::info($sformatf("  device tag %0d: %s sent %0d granted %0d received %0d of %0d, open grants %0d, answer queued %0d",
                                                       tag, device.live[tag].cmd.describe(), device.live[tag].sent, device.live[tag].granted,
                                                       device.live[tag].received, device.live[tag].transfer, device.live[tag].grant_end.size(),
                                                       device.live[tag].answer_queued));
    for (int q = 0; q < MaxQueues; q++)
      if (host.sq_on[q]) tb_log::info($sformatf("  SQ %0d posted %0d, %0d known read", q, host.sq_posted[q], host.sq_freed[q]));
  endfunction

  // RESET AND SETUP
  // Asserts reset away from a clock edge and releases it at a falling edge,
  // so the next rising edge is the first cycle after reset.
  task apply_reset(int unsigned cycles);
    @(posedge vif.clk);
    case (rng.range(1, 3))
      1: #1;
      2: #2;
      default: #4;
    endcase
    vif.rst_n = 1'b0;
    host.forget();

    // A write of CTRL.ENABLE and a read are offered throughout reset and
    // must not be taken.
    vif.axil_req = '0;
    vif.axil_req.aw.addr = RegCtrl;
    vif.axil_req.w.data = 32'h1;
    vif.axil_req.w.strb = 4'hF;
    vif.axil_req.ar.addr = RegId;
    vif.axil_req.aw_valid = 1'b1;
    vif.axil_req.w_valid = 1'b1;
    vif.axil_req.ar_valid = 1'b1;
    repeat (cycles) @(posedge vif.clk);
    @(negedge vif.clk);
    regs.idle();
    vif.rst_n = 1'b1;
  endtask

  task check_reset_values();
    regs.expect_read(RegId, IdValue, 32'hFFFF_FFFF, "ID");
    regs.expect_read(RegVersion, VersionValue, 32'hFFFF_FFFF, "VERSION");
    regs.expect_read(RegCaps, {8'd32, 8'd32, 16'd256}, 32'hFFFF_FFFF, "CAPS");
    regs.expect_read(RegCtrl, 32'h0, 32'h1, "CTRL");
    regs.expect_read(RegStatus, 32'h1, 32'h3, "STATUS");
    regs.expect_read(RegTagLimit, 32'd256, 32'h1FF, "TAG_LIMIT");
    regs.expect_read(RegDoutSeg, 32'd8192, 32'h1FFFF, "DOUT_SEG");
    regs.expect_read(RegGrantLimit, 32'd4, 32'h7, "GRANT_LIMIT");
    regs.expect_read(RegErrCount, 32'h0, 32'hFFFF_FFFF, "ERR_COUNT");
    regs.expect_read(RegLateCount, 32'h0, 32'hFFFF_FFFF, "LATE_COUNT");
  endtask

  static function int unsigned effective_segment(int unsigned value);
    int unsigned rounded = value & 32'h1FFF8;
    if (rounded < 64) return 64;
    if (rounded > 65536) return 65536;
    return rounded;
  endfunction

  // Limits go in while the engine is disabled, and the device model is told
  // the values the engine must obey.
  task set_limits(int unsigned tag_limit, int unsigned segment, int unsigned grant_limit);
    int unsigned effective_tags = tag_limit < 1 ? 1 : tag_limit > 256 ? 256 : tag_limit;
    int unsigned effective_grants = grant_limit < 1 ? 1 : grant_limit > 4 ? 4 : grant_limit;
    regs.write(RegTagLimit, tag_limit);
    regs.write(RegDoutSeg, segment);
    regs.write(RegGrantLimit, grant_limit);
    regs.expect_read(RegTagLimit, effective_tags, 32'h1FF, "TAG_LIMIT");
    regs.expect_read(RegDoutSeg, effective_segment(segment), 32'h1FFFF, "DOUT_SEG");
    regs.expect_read(RegGrantLimit, effective_grants, 32'h7, "GRANT_LIMIT");
    device.tag_limit = effective_tags;
    device.dout_segment = effective_segment(segment);
    device.grant_limit = effective_grants;
  endtask

  task set_segment(int unsigned segment);
    regs.write(RegDoutSeg, segment);
    regs.expect_read(RegDoutSeg, effective_segment(segment), 32'h1FFFF, "DOUT_SEG");
    device.dout_segment = effective_segment(segment);
  endtask

  task simple_setup(int unsigned sq_size = 16, int unsigned cq_size = 16, bit irq = 1'b0);
    check_reset_values();
    host.setup_cq(0, cq_size, irq);
    host.setup_sq(0, 0, sq_size);
    host.enable();
    host.start_service();
  endtask

  function int unsigned take_lba(int unsigned blocks);
    int unsigned lba = next_lba;
    next_lba += blocks + rng.range(1, 8);
    return lba;
  endfunction

  // Every command is answered and checked, the engine is idle, and its
  // pointers agree with what software consumed.
  task finish(longint unsigned max_cycles);
    bit [31:0] value;
    int unsigned tries = 0;
    host.wait_idle(max_cycles);
    do begin
      repeat (20) @(negedge vif.clk);
      regs.read(RegStatus, value);
      tries++;
    end while (value[0] !== 1'b1 && tries < 50);
    tb_log::check(value[1:0] == 2'b01, $sformatf("STATUS reads 0x%08x after the last completion, expected IDLE", value));
    if (!log_count_unknown) regs.expect_read(RegErrCount, expected_log_errors, 32'hFFFF_FFFF, "ERR_COUNT");
    regs.expect_read(RegLateCount, expected_late, 32'hFFFF_FFFF, "LATE_COUNT");
    for (int q = 0; q < MaxQueues; q++) begin
      if (host.cq_on[q])
        regs.expect_read(tb_host::cq_reg(q, QPointer), {15'd0, host.cq_phase[q], 4'd0, 12'(host.cq_head[q])}, 32'h0001_0FFF, $sformatf("CQ%0d_TAIL", q));
      if (host.sq_on[q])
        regs.expect_read(tb_host::sq_reg(q, QPointer), {15'd0, 1'b0, 4'd0, 12'(host.sq_tail[q])}, 32'h0001_0FFF, $sformatf("SQ%0d_HEAD", q));
    end
    model.final_check();
    tb_log::check(model.completions == host.submitted && host.submitted > 0,
                  $sformatf("%0d completions checked for %0d commands", model.completions, host.submitted));
    tb_log::info($sformatf("commands %0d, most tags live %0d, Data In %0d, RTT %0d, Data Out %0d",
                           host.submitted, device.most_live, device.data_in_packets, device.rtt_packets, device.data_out_packets));
  endtask

  task drain_log();
    bit [31:0] value;
    int unsigned reads = 0;
    do begin
      regs.read(RegErrLog, value);
      reads++;
    end while (value[31] && reads < 40);
    tb_log::check(!value[31], "ERR_LOG still holds entries after 40 reads of a 16-entry log");
  endtask

  // TESTS
  task read_96k();
    tb_cmd cmd;
    simple_setup();
    cmd = host.read10(0, 8'h00, take_lba(24), 24, 64);
    host.submit(cmd);
    finish(200000);
    tb_log::check(cmd.expected_transfer == 98304, $sformatf("96 KB read moved %0d bytes", cmd.expected_transfer));
    tb_log::check(device.data_in_packets == 3, $sformatf("96 KB read took %0d Data In UPIUs, expected 3", device.data_in_packets));
  endtask

  task write_64k();
    tb_cmd first;
    tb_cmd second;
    simple_setup();
    device.grant_sizes = '{24576, 32768, 8192};
    first = host.write10(0, 8'h00, take_lba(16), 16, 48);
    host.submit(first);
    host.wait_idle(200000);
    tb_log::check(device.rtt_packets == 3 && device.data_out_packets == 8,
                  $sformatf("64 KB write with 8 KiB segments: %0d RTT and %0d Data Out, expected 3 and 8", device.rtt_packets, device.data_out_packets));

    set_segment(32768);
    second = host.write10(0, 8'h01, take_lba(16), 16, 48);
    host.submit(second);
    finish(200000);
    tb_log::check(device.rtt_packets == 6 && device.data_out_packets == 11,
                  $sformatf("64 KB write with 32 KiB segments: %0d RTT and %0d Data Out in all, expected 6 and 11", device.rtt_packets, device.data_out_packets));
  endtask

  task tur();
    tb_cmd cmds[$];
    simple_setup();
    cmds.push_back(host.test_unit_ready(0, 8'h00, 64));
    cmds.push_back(host.verify10(0, 8'h00, take_lba(8), 8, 52));
    cmds.push_back(host.test_unit_ready(0, 8'h02, 16));
    cmds.push_back(host.test_unit_ready(0, 8'hD0, 32));
    cmds.push_back(host.verify10(0, 8'h81, 0, 1, 60));
    cmds.push_back(host.test_unit_ready(0, 8'h01, 0));
    foreach (cmds[i]) host.submit(cmds[i], i == cmds.size() - 1);
    finish(100000);
    foreach (cmds[i]) begin
      bit [7:0] expected = cmds[i].desc.lun[LunWlunBit] && cmds[i].opcode() != OpTestUnitReady ? ScsiCheckCondition : ScsiGood;
      tb_log::check(cmds[i].answer != null && cmds[i].answer.status() == expected,
                    $sformatf("%s was not answered with status 0x%02x", cmds[i].describe(), expected));
    end
    tb_log::check(device.data_in_packets == 0 && device.rtt_packets == 0 && device.data_out_packets == 0,
                  "commands without data moved data");
  endtask

  task check_condition();
    tb_cmd cmds[$];
    simple_setup(8, 8, 1'b1);
    cmds.push_back(host.read10(0, 8'h00, take_lba(8), 8, 96));
    cmds[0].plan = PlanCheck;
    cmds.push_back(host.read10(0, 8'h01, take_lba(16), 16, 40));
    cmds[1].plan = PlanCheck;
    cmds[1].partial_bytes = 12288;
    cmds.push_back(host.read10(0, 8'h00, take_lba(4), 4, 52));
    foreach (cmds[i]) host.submit(cmds[i]);
    finish(200000);
    foreach (cmds[i]) begin
      if (cmds[i].plan == PlanCheck)
        tb_log::check(cmds[i].answer != null && cmds[i].answer.status() == ScsiCheckCondition && cmds[i].answer.segment_length() == 20,
                      $sformatf("%s was not answered with CHECK CONDITION and sense data", cmds[i].describe()));
    end
  endtask

  task rw_one_queue();
    mixed_one_queue(24, 4);
  endtask

  task tag_limit_one();
    mixed_one_queue(10, 1);
    tb_log::check(device.most_live == 1, $sformatf("%0d tags in flight with TAG_LIMIT 1", device.most_live));
  endtask

  // Random READ(10) and WRITE(10) on one queue with a small tag limit.
  task mixed_one_queue(int unsigned count, int unsigned tag_limit);
    check_reset_values();
    set_limits(tag_limit, 8192, 4);
    host.setup_cq(0, 8, 1'b0);
    host.setup_sq(0, 0, 8);
    host.enable();
    host.start_service();
    device.first_delay_max = 600;
    for (int i = 0; i < int'(count); i++) begin
      int unsigned blocks = rng.chance(25) ? rng.range(17, 64) : rng.range(1, 16);
      bit [7:0] lun = 8'(rng.range(0, 3));
      tb_cmd cmd = rng.chance(50) ? host.read10(0, lun, take_lba(blocks), blocks, rng.chance(50) ? rng.range(1, 80) : 0)
                                  : host.write10(0, lun, take_lba(blocks), blocks, rng.chance(50) ? rng.range(1, 80) : 0);
      host.submit(cmd, rng.chance(70) || i == int'(count) - 1);
    end
    host.ring(0);
    finish(3000000);
    if (tag_limit > 1) tb_log::check(device.most_live > 1, $sformatf("only %0d tags were ever in flight", device.most_live));
  endtask

  // Descriptors that fail the engine's checks complete with their code and
  // response 0x83 and send nothing, while good ones around them run.
  task descriptor_checks();
    tb_cmd cmds[$];
    tb_cmd bad[$];
    bit [31:0] value;
    bit [31:0] count;
    simple_setup();

    cmds.push_back(host.read10(0, 8'h00, take_lba(2), 2, 40));
    bad.push_back(host.read10(0, 8'h00, take_lba(1), 1, 40));
    bad[$].desc.kind = 2'd3;
    bad[$].expected_error = 8'h04;
    bad.push_back(host.read10(0, 8'h00, take_lba(1), 1, 40));
    bad[$].desc.expected_length = 32'h0200_0001;
    bad[$].expected_error = 8'h01;
    bad.push_back(host.read10(0, 8'h00, take_lba(1), 1, 40));
    bad[$].desc.direction = 2'd3;
    bad[$].expected_error = 8'h02;
    bad.push_back(host.test_unit_ready(0, 8'h00, 40));
    bad[$].desc.direction = DirRead;
    bad[$].expected_error = 8'h02;
    bad.push_back(host.read10(0, 8'h00, take_lba(1), 1, 40));
    bad[$].desc.direction = DirNone;
    bad[$].expected_error = 8'h02;
    bad.push_back(host.read10(0, 8'h00, take_lba(1), 1, 40));
    bad[$].desc.scatter_count = 16'd0;
    bad[$].expected_error = 8'h03;
    bad.push_back(host.test_unit_ready(0, 8'h00, 40));
    bad[$].desc.kind = 2'd2;
    bad[$].desc.direction = DirWrite;
    bad[$].expected_error = 8'h02;
    bad.push_back(host.read10(0, 8'h00, take_lba(1), 1, 40));
    bad[$].desc.kind = 2'd1;
    bad[$].expected_error = 8'h02;
    bad.push_back(host.write10(0, 8'h00, take_lba(4), 4, 40));
    bad[$].desc.kind = 2'd1;
    bad[$].expected_error = 8'h05;

    foreach (bad[i]) begin
      bad[i].not_sent = 1'b1;
      cmds.push_back(bad[i]);
    end
    cmds.push_back(host.write10(0, 8'h01, take_lba(3), 3, 40));
    foreach (cmds[i]) host.submit(cmds[i], i == cmds.size() - 1);

    // Failed checks may or may not be logged, so the count is left out.
    log_count_unknown = 1'b1;
    finish(200000);
    drain_log();

    // Doorbells at or above the queue size are ignored and logged.
    regs.read(RegErrCount, count);
    regs.write(tb_host::sq_reg(0, QDoorbell), host.sq_size[0]);
    regs.write(tb_host::cq_reg(0, QDoorbell), host.cq_size[0] + 3);
    repeat (20) @(negedge vif.clk);
    regs.expect_read(tb_host::sq_reg(0, QDoorbell), host.sq_tail[0], 32'h0FFF, "SQ0_TAIL after a doorbell past the size");
    regs.expect_read(tb_host::cq_reg(0, QDoorbell), host.cq_head[0], 32'h0FFF, "CQ0_HEAD after a doorbell past the size");
    regs.expect_read(RegErrCount, count + 2, 32'hFFFF_FFFF, "ERR_COUNT after two bad doorbells");
    for (int i = 0; i < 3; i++) begin
      regs.read(RegErrLog, value);
      if (i == 2) tb_log::check(!value[31], $sformatf("ERR_LOG holds an extra entry 0x%08x", value));
      else tb_log::check(value[31] && value[7:0] == 8'h40 && value[15:8] == (i == 0 ? 8'h00 : 8'h20),
                         $sformatf("ERR_LOG entry %0d is 0x%08x, expected code 0x40 for %s 0", i, value, i == 0 ? "SQ" : "CQ"));
    end
  endtask

  task random_command(int sq, int unsigned max_blocks);
    tb_cmd cmd;
    int unsigned pick = rng.range(0, 99);
    int unsigned blocks = rng.chance(20) ? rng.range(1, max_blocks) : rng.range(1, max_blocks / 4 > 0 ? max_blocks / 4 : 1);
    bit [7:0] lun = rng.chance(5) ? 8'hD0 : 8'(rng.range(0, 7));
    int unsigned response_length = rng.chance(60) ? rng.range(1, 120) : 0;
    if (pick < 40) cmd = host.read10(sq, lun, take_lba(blocks), blocks, response_length);
    else if (pick < 80) cmd = host.write10(sq, lun, take_lba(blocks), blocks, response_length);
    else if (pick < 90) cmd = host.test_unit_ready(sq, lun, response_length);
    else cmd = host.verify10(sq, lun, take_lba(blocks), blocks, response_length);

    // Expected lengths that differ from the CDB give overflow and underflow.
    if (cmd.desc.direction != DirNone && rng.chance(10)) begin
      tb_cmd shaped;
      int unsigned length = rng.chance(50) ? cmd.desc.expected_length + rng.range(1, 9000)
                                           : rng.range(1, cmd.desc.expected_length);
      shaped = host.new_command(sq, cmd.opcode(), lun, cmd.lba(), blocks, cmd.desc.direction, length, response_length);
      cmd = shaped;
    end

    pick = rng.range(0, 99);
    if (pick < 5) begin
      cmd.plan = PlanCheck;
      cmd.partial_bytes = rng.chance(50) ? 0 : rng.range(1, cmd.desc.expected_length + 1);
    end else if (pick < 10) cmd.plan = PlanBusy;
    else if (pick < 14) cmd.plan = PlanReject;
    host.submit(cmd, rng.chance(60));
  endtask

  // Several queues, random limits, segment sizes and grants, with
  // backpressure on every port.
  task rw_random();
    int unsigned queues = rng.range(3, 6);
    int unsigned per_queue = 18;
    int unsigned segments[$] = '{512, 4096, 8192, 20004, 65536, 100};
    g_cfg.set_backpressure(70, 25);
    g_cfg.latency_jitter = 60;
    regs.max_delay = 3;
    device.din_segment = rng.chance(50) ? 32768 : 8 * rng.range(64, 2048);
    device.grant_sizes.delete();
    repeat (rng.range(1, 4)) device.grant_sizes.push_back(rng.chance(30) ? rng.range(1, 20000) : 4096 * rng.range(1, 8));
    check_reset_values();
    set_limits(rng.chance(50) ? 256 : rng.range(2, 40), segments[rng.range(0, segments.size() - 1)], rng.range(1, 4));
    for (int q = 0; q < 3; q++) host.setup_cq(q, rng.range(3, 12), q != 0, q == 2 ? 3 : 1, q == 2 ? 16 : 0);
    for (int q = 0; q < int'(queues); q++) host.setup_sq(q, q % 3, rng.range(4, 24), rng.range(1, 4));
    host.enable();
    host.start_service();
    tb_log::info($sformatf("rw_random: %0d SQs, Data In segment %0d, Data Out segment %0d, grant limit %0d, tag limit %0d, grants %p",
                           queues, device.din_segment, device.dout_segment, device.grant_limit, device.tag_limit, device.grant_sizes));
    // The service loops are children of this process too, so the
    // submitters are counted rather than joined.
    submitters = queues;
    for (int q = 0; q < int'(queues); q++) begin
      automatic int sq = q;
      fork
        begin
          for (int i = 0; i < int'(per_queue); i++) begin
            random_command(sq, 32);
            if (rng.chance(20)) repeat (rng.range(1, 400)) @(negedge vif.clk);
          end
          host.ring(sq);
          submitters--;
        end
      join_none
    end
    while (submitters > 0) @(negedge vif.clk);
    finish(4000000);
  endtask

  // Traffic, a reset in its middle, register and doorbell accesses in the
  // first cycle after it, then traffic again.
  task reset_mid_traffic();
    bit [31:0] id;
    simple_setup(16, 16, 1'b0);
    for (int i = 0; i < 12; i++) begin
      int unsigned blocks = rng.range(1, 24);
      host.submit(rng.chance(50) ? host.read10(0, 8'h00, take_lba(blocks), blocks, 40) : host.write10(0, 8'h00, take_lba(blocks), blocks, 40), 1'b1);
    end
    repeat (rng.range(1500, 5000)) @(negedge vif.clk);
    tb_log::info($sformatf("reset with %0d commands open", model.live.num()));
    // A request taken in the edge before reset asserts is legal, so the port
    // must be idle only from reset on.
    fork
      apply_reset(rng.range(3, 20));
      begin
        @(negedge vif.rst_n);
        g_cfg.axi_must_be_idle = 1'b1;
      end
    join
    fork
      regs.write(tb_host::sq_reg(0, QDoorbell), 32'd1, 4'hF, 1'b1);
      regs.read(RegId, id, 1'b1);
    join
    tb_log::check(id == IdValue, $sformatf("ID read in the first cycle after reset returned 0x%08x", id));
    regs.expect_read(tb_host::sq_reg(0, QDoorbell), 32'h0, 32'h0FFF, "SQ0_TAIL after a doorbell to a disabled queue");
    regs.expect_read(tb_host::sq_reg(0, QPointer), 32'h0, 32'h1_0FFF, "SQ0_HEAD");
    repeat (50) @(negedge vif.clk);
    g_cfg.axi_must_be_idle = 1'b0;
    host.submitted = 0;
    model.completions = 0;
    model.finished.delete();

    simple_setup(16, 8, 1'b1);
    for (int i = 0; i < 12; i++) begin
      int unsigned blocks = rng.range(1, 24);
      host.submit(rng.chance(50) ? host.read10(0, 8'h01, take_lba(blocks), blocks, 40) : host.write10(0, 8'h01, take_lba(blocks), blocks, 40), 1'b1);
    end
    finish(2000000);
  endtask

  `include "tb_corner_tests.svh"
  `include "tb_cover_tests.svh"
  `include "tb_reg_tests.svh"
  `include "tb_link_reset_tests.svh"
endclass
