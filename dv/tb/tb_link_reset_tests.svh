  task run_link_reset(string name, output bit found);
    found = 1'b1;
    case (name)
      "link_cut_data_out": link_cut_data_out();
      "link_cut_data_in": link_cut_data_in();
      "link_cut_response": link_cut_response();
      "link_run_idle": link_run_idle();
      "engine_reset_alone": engine_reset_alone();
      default: found = 1'b0;
    endcase
  endtask

  // HELPERS
  function void need_link_models();
    if (g_link_run == null) $fatal(1, "the link reset tests need the plain build, where the link models play the link layer");
  endfunction

  task wait_link_cut(bit transmit, int unsigned count, string what, int unsigned max_cycles = 200000);
    int unsigned cycles = 0;
    while ((transmit ? g_link_run.tx_cuts.size() : g_link_run.rx_cuts.size()) < count && cycles < max_cycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    if ((transmit ? g_link_run.tx_cuts.size() : g_link_run.rx_cuts.size()) < count) begin
      tb_log::error($sformatf("link run: %s was never cut", what));
      $fatal(1, "cut missing");
    end
  endtask

  // Polls host memory until it holds the expected bytes.
  task wait_image(longint unsigned address, const ref bit [7:0] image[$], input int unsigned max_cycles, input string what);
    int unsigned cycles = 0;
    int mismatch;
    do begin
      mismatch = -1;
      foreach (image[i]) begin
        if (g_mem.read8(address + 64'(i)) != image[i]) begin
          mismatch = i;
          break;
        end
      end
      if (mismatch < 0) break;
      @(negedge vif.clk);
      cycles++;
    end while (cycles < max_cycles);
    tb_log::check(mismatch < 0, $sformatf("%s: byte %0d is 0x%02x after %0d cycles, expected 0x%02x", what, mismatch,
                                          mismatch < 0 ? 8'h00 : g_mem.read8(address + 64'(mismatch)), max_cycles,
                                          mismatch < 0 ? 8'h00 : image[mismatch]));
  endtask

  task submit_mixed(int unsigned count, bit [7:0] lun, int unsigned max_blocks);
    for (int i = 0; i < int'(count); i++) begin
      int unsigned blocks = rng.range(1, max_blocks);
      int unsigned response_length = rng.chance(50) ? rng.range(1, 80) : 0;
      int unsigned pick = rng.range(0, 9);
      tb_cmd cmd = pick < 4 ? host.read10(0, lun, take_lba(blocks), blocks, response_length)
                 : pick < 8 ? host.write10(0, lun, take_lba(blocks), blocks, response_length)
                 : host.test_unit_ready(0, lun, response_length);
      host.submit(cmd, rng.chance(70) || i == int'(count) - 1);
    end
    host.ring(0);
  endtask

  // DATA OUT CUT BY A LINK RESET
  // The first 8 KiB segment of a 16 KiB grant loses its link at about beat
  // 200. The engine drops the rest of the segment, sends the next one whole
  // and the write completes once the device answers.
  task link_cut_data_out();
    tb_cmd cut_cmd;
    tb_cmd other;
    tb_dev_task cut_task;
    tb_dev_task other_task;
    tb_link_cut cut;
    int unsigned cut_beats = rng.range(190, 210);

    need_link_models();
    directed_setup(256, 8192, 4);
    cut_cmd = host.write10(0, 8'h00, take_lba(4), 4, 48);
    cut_cmd.manual = 1'b1;
    other = host.write10(0, 8'h01, take_lba(2), 2, 48);
    other.manual = 1'b1;
    host.submit(cut_cmd);
    host.submit(other);
    wait_task(cut_cmd, cut_task);
    wait_task(other, other_task);

    g_link_run.arm_tx_cut(TypeDataOut, int'(cut_task.tag), cut_beats);
    device.push(device.make_rtt(cut_task, 16384));
    device.push(device.make_rtt(other_task, 8192));
    wait_link_cut(1'b1, 1, "the Data Out");
    cut = g_link_run.tx_cuts[0];
    tb_log::check(cut.beats == cut_beats && !cut.engine_reset && cut.packet.kind() == TypeDataOut
                  && cut.packet.tag() == cut_task.tag && cut.packet.word2() == 0 && cut.packet.segment_length() == 8192,
                  $sformatf("link_cut_data_out: cut after %0d beats of %s, planned %0d beats of the segment at 0 of tag %0d",
                            cut.beats, cut.packet.describe(), cut_beats, cut_task.tag));
    model.data_out_cut(cut_cmd, 8192);

    wait_received(cut_task, 16384);
    wait_received(other_task, 8192);
    device.push(device.make_answer(cut_task));
    device.push(device.make_answer(other_task));
    wait_completed(cut_cmd);
    wait_completed(other);

    submit_mixed(10, 8'h02, 12);
    finish(1000000);
    expect_log_empty("a Data Out cut by a link reset");
    tb_log::check(g_link_run.tx_cuts.size() == 1 && g_link_run.rx_cuts.size() == 0 && g_link_run.beats_checked > 0,
                  $sformatf("link_cut_data_out: %0d transmit and %0d receive cuts, %0d beats checked after the cut",
                            g_link_run.tx_cuts.size(), g_link_run.rx_cuts.size(), g_link_run.beats_checked));
  endtask

  // DATA IN CUT BY A LINK RESET
  // A 16 KiB Data In loses its link at a random data beat with another
  // read's Data In right behind it. The other read's next Data In is cut
  // right after its header, which leaves its offset alone, so it is sent
  // again. Last, a Data In for a tag that is not live is cut, which is late
  // traffic because its header is whole.
  task link_cut_data_in();
    tb_cmd cut_cmd;
    tb_cmd other;
    tb_dev_task cut_task;
    tb_dev_task other_task;
    tb_upiu packet;
    tb_upiu stray;
    tb_link_cut cut;
    bit [7:0] free_tag = 8'd200;
    bit moved;
    int unsigned cut_beats = rng.range(HeaderBytes / 8 + 1, HeaderBytes / 8 + 16384 / 8 - 1);

    need_link_models();
    directed_setup();
    cut_cmd = host.read10(0, 8'h00, take_lba(16), 16, 48);
    cut_cmd.manual = 1'b1;
    other = host.read10(0, 8'h01, take_lba(8), 8, 48);
    other.manual = 1'b1;
    host.submit(cut_cmd);
    host.submit(other);
    wait_task(cut_cmd, cut_task);
    wait_task(other, other_task);

    device.push(device.make_data_in(cut_task, 16384));
    packet = device.make_data_in(cut_task, 16384);
    g_link_run.arm_rx_cut(packet, cut_beats);
    device.push(packet);
    device.push(device.make_data_in(other_task, 8192));
    wait_link_cut(1'b0, 1, "the Data In");
    cut = g_link_run.rx_cuts[0];
    tb_log::check(cut.packet == packet && cut.beats == cut_beats && !cut.engine_reset,
                  $sformatf("link_cut_data_in: cut after %0d beats of %s, planned %0d", cut.beats, cut.packet.describe(), cut_beats));
    moved = model.data_in_cut(cut_cmd, packet, cut.beats);
    tb_log::check(moved, "link_cut_data_in: the model left the offset after a cut past a data beat");
    wait_delivered();
    expect_log(8'h15, cut_task.tag, 1, 1, "a Data In cut by a link reset");

    packet = device.make_data_in(other_task, 8192);
    g_link_run.arm_rx_cut(packet, HeaderBytes / 8);
    device.push(packet);
    wait_link_cut(1'b0, 2, "the Data In after its header");
    cut = g_link_run.rx_cuts[1];
    tb_log::check(cut.packet == packet && cut.beats == HeaderBytes / 8,
                  $sformatf("link_cut_data_in: cut after %0d beats of %s, planned the header", cut.beats, cut.packet.describe()));
    moved = model.data_in_cut(other, packet, cut.beats);
    tb_log::check(!moved, "link_cut_data_in: the model moved the offset after a cut at the end of the header");
    device.take_back_data_in(other_task, packet);
    device.push(device.make_data_in(other_task, 8192));
    wait_delivered();
    expect_log(8'h15, other_task.tag, 1, 1, "a Data In cut after its header");

    while (free_tag == cut_task.tag || free_tag == other_task.tag) free_tag++;
    stray = tb_device::stray(TypeDataIn, 8'h00, free_tag, 0, 4096);
    g_link_run.arm_rx_cut(stray, rng.range(HeaderBytes / 8 + 1, HeaderBytes / 8 + 4096 / 8 - 1));
    device.push(stray);
    device.push(device.make_data_in(cut_task, 65536 - cut_task.sent));
    wait_link_cut(1'b0, 3, "the Data In for a free tag");
    expected_late++;

    device.push(device.make_data_in(other_task, 32768 - other_task.sent));
    device.push(device.make_answer(cut_task));
    device.push(device.make_answer(other_task));
    finish(300000);
    expect_log_empty("Data In cut by a link reset");
    tb_log::check(g_link_run.rx_cuts.size() == 3 && g_link_run.tx_cuts.size() == 0,
                  $sformatf("link_cut_data_in: %0d receive and %0d transmit cuts, expected 3 and 0",
                            g_link_run.rx_cuts.size(), g_link_run.tx_cuts.size()));
  endtask

  // RESPONSE CUT BY A LINK RESET
  // A CHECK CONDITION Response with sense data (seven beats) loses its link
  // after four to six beats, with another command's Response right behind.
  // The response buffer is shorter than the Response, so the later whole
  // answer covers every byte of it.
  task link_cut_response();
    tb_cmd cut_cmd;
    tb_cmd other;
    tb_dev_task cut_task;
    tb_dev_task other_task;
    tb_upiu answer;
    tb_upiu copy;
    tb_link_cut cut;
    bit [7:0] image[$];
    int unsigned cut_beats = rng.range(HeaderBytes / 8, HeaderBytes / 8 + 2);

    need_link_models();
    directed_setup();
    cut_cmd = host.read10(0, 8'h00, take_lba(1), 1, 48);
    cut_cmd.manual = 1'b1;
    cut_cmd.plan = PlanCheck;
    other = host.test_unit_ready(0, 8'h01, 40);
    other.manual = 1'b1;
    host.submit(cut_cmd);
    host.submit(other);
    wait_task(cut_cmd, cut_task);
    wait_task(other, other_task);

    answer = device.make_answer(cut_task);
    copy = new();
    copy.bytes = answer.bytes;
    g_link_run.arm_rx_cut(copy, cut_beats);
    device.push(copy);
    device.push(device.make_answer(other_task));
    wait_link_cut(1'b0, 1, "the Response");
    cut = g_link_run.rx_cuts[0];
    tb_log::check(cut.packet == copy && cut.beats == cut_beats && !cut.engine_reset,
                  $sformatf("link_cut_response: cut after %0d beats of %s, planned %0d", cut.beats, cut.packet.describe(), cut_beats));
    model.answer_cut(cut_cmd);
    model.cut_answer_image(cut_cmd, copy, cut.beats, image);
    wait_image(cut_cmd.desc.response_address, image, 20000, "link_cut_response: response buffer after the cut Response");

    wait_completed(other);
    tb_log::check(!cut_cmd.completed, "link_cut_response: the cut Response answered its command");
    expect_log(8'h15, cut_task.tag, 1, 1, "a Response cut by a link reset");

    device.push(answer);
    finish(200000);
    expect_log_empty("a Response cut by a link reset");
  endtask

  // RUN INPUT LOW WITH NO PACKET OPEN
  // Short link resets fall between packets while traffic runs with
  // backpressure, often while the engine offers a first beat or the link
  // holds a packet it has not started. Nothing may change.
  task link_run_idle();
    need_link_models();
    g_cfg.tx_ready_percent = 60;
    g_cfg.rx_gap_percent = 20;
    g_link_run.idle_pulses = 1'b1;
    g_link_run.idle_gap_min = 20;
    g_link_run.idle_gap_max = 300;
    check_reset_values();
    set_limits(8, 4096, 2);
    host.setup_cq(0, 16, 1'b0);
    host.setup_sq(0, 0, 16);
    host.enable();
    host.start_service();
    device.din_segment = 8192;
    device.grant_sizes = '{8192, 4096};
    submit_mixed(24, 8'h00, 8);
    finish(2000000);
    $display("link_run_idle: %0d run pulses, %0d over an offered first beat, %0d over a packet waiting at the link",
             g_link_run.idle_count, g_link_run.idle_over_offer, g_link_run.idle_over_waiting);
    tb_log::check(g_link_run.tx_cuts.size() == 0 && g_link_run.rx_cuts.size() == 0,
                  $sformatf("link_run_idle: %0d transmit and %0d receive packets cut", g_link_run.tx_cuts.size(), g_link_run.rx_cuts.size()));
    tb_log::check(g_link_run.idle_count >= 20 && g_link_run.idle_over_offer > 0 && g_link_run.idle_over_waiting > 0,
                  "link_run_idle: too few run pulses, or none over an offered beat or a waiting packet");
  endtask

  // ENGINE RESET ALONE
  // The engine is reset while a Data Out and a Data In are open and the link
  // models stay up. They drop what remains of both packets, keep the packets
  // they had not started, and deliver those whole after the reset, where
  // every one is late traffic.
  task engine_reset_alone();
    bit [31:0] id;
    longint unsigned delivered_at_reset;
    int unsigned cycles = 0;
    tb_link_cut tx_cut;
    tb_link_cut rx_cut;

    need_link_models();
    simple_setup(16, 16, 1'b0);
    for (int i = 0; i < 12; i++) begin
      int unsigned blocks = rng.range(4, 24);
      host.submit(rng.chance(50) ? host.read10(0, 8'h00, take_lba(blocks), blocks, 40)
                                 : host.write10(0, 8'h00, take_lba(blocks), blocks, 40), 1'b1);
    end

    while (!(g_link_run.tx_kind == TypeDataOut && g_link_run.tx_beats >= 16 && g_link_run.tx_left() > 4
             && g_link_run.rx_beats >= 16 && g_link_run.rx_left() > 4) && cycles < 400000) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(cycles < 400000, "engine_reset_alone: a Data Out and a Data In were never open together");
    tb_log::info($sformatf("reset with %0d commands open, Data Out at beat %0d, Data In at beat %0d", model.live.num(),
                           g_link_run.tx_beats, g_link_run.rx_beats));

    vif.engine_reset_only = 1'b1;
    fork
      apply_reset(rng.range(3, 20));
      begin
        @(negedge vif.rst_n);
        device.forget_tasks();
        delivered_at_reset = device.delivered;
        g_cfg.axi_must_be_idle = 1'b1;
        #1;
        tb_log::check(vif.link_run === 1'b0, "engine_reset_alone: link_run_o is not low in reset");
      end
    join

    // First cycle after reset
    fork
      regs.write(tb_host::sq_reg(0, QDoorbell), 32'd1, 4'hF, 1'b1);
      regs.read(RegId, id, 1'b1);
      begin
        @(posedge vif.clk);
        #1;
        tb_log::check(vif.link_run === 1'b1, "engine_reset_alone: link_run_o is not high in the first cycle after reset");
      end
    join
    tb_log::check(id == IdValue, $sformatf("ID read in the first cycle after reset returned 0x%08x", id));
    regs.expect_read(tb_host::sq_reg(0, QDoorbell), 32'h0, 32'h0FFF, "SQ0_TAIL after a doorbell to a disabled queue");

    wait_delivered();
    expected_late = int'(device.delivered - delivered_at_reset);
    regs.expect_read(RegLateCount, expected_late, 32'hFFFF_FFFF, "LATE_COUNT after the packets the link held");
    regs.expect_read(RegErrCount, 32'h0, 32'hFFFF_FFFF, "ERR_COUNT after the packets the link held");
    foreach (g_link_run.tx_cuts[i]) if (g_link_run.tx_cuts[i].engine_reset) tx_cut = g_link_run.tx_cuts[i];
    foreach (g_link_run.rx_cuts[i]) if (g_link_run.rx_cuts[i].engine_reset) rx_cut = g_link_run.rx_cuts[i];
    tb_log::check(tx_cut != null && tx_cut.packet.kind() == TypeDataOut && g_link_run.tx_cuts.size() == 1,
                  $sformatf("engine_reset_alone: %0d transmit packets cut, expected the open Data Out", g_link_run.tx_cuts.size()));
    tb_log::check(rx_cut != null && rx_cut.packet.kind() == TypeDataIn && g_link_run.rx_cuts.size() == 1,
                  $sformatf("engine_reset_alone: %0d receive packets cut, expected the open Data In", g_link_run.rx_cuts.size()));
    tb_log::info($sformatf("%0d packets held by the link delivered after the reset", expected_late));

    g_cfg.axi_must_be_idle = 1'b0;
    vif.engine_reset_only = 1'b0;
    host.submitted = 0;
    model.completions = 0;
    model.finished.delete();
    host.setup_cq(0, 8, 1'b1);
    host.setup_sq(0, 0, 16);
    host.enable();
    host.start_service();
    for (int i = 0; i < 12; i++) begin
      int unsigned blocks = rng.range(1, 24);
      host.submit(rng.chance(50) ? host.read10(0, 8'h01, take_lba(blocks), blocks, 40)
                                 : host.write10(0, 8'h01, take_lba(blocks), blocks, 40), 1'b1);
    end
    finish(2000000);
    tb_log::check(g_link_run.beats_checked > 0, "engine_reset_alone: no transmit beat was checked after the reset");
  endtask
