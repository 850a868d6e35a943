class tb_link_bridge_tests extends tb_tests;
  localparam int HostEnd = 0;
  localparam int DeviceEnd = 1;
  localparam int unsigned ResetBeat = 200;   // beats of the cut packet taken before a reset
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned WaitCycles = 200000;
  localparam bit [11:0] LinkRegCtrl = mo_link_pkg::RegCtrl;

  tb_link_access link;

  function new(virtual tb_ctl_if vif, longint unsigned seed);
    super.new(vif, seed);
    device.model = model;
  endfunction

  static function bit owns(string name);
    case (name)
      "reset_engine_dout", "reset_engine_din", "reset_link_dout", "reset_link_din", "reset_first_cycle": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  virtual task run(string name);
    link = g_link;
    device.cuts_expected = 1'b1;
    case (name)
      "reset_engine_dout": reset_engine_dout();
      "reset_engine_din": reset_engine_din();
      "reset_link_dout": reset_link_dout();
      "reset_link_din": reset_link_din();
      "reset_first_cycle": reset_first_cycle();
      default: super.run(name);
    endcase
  endtask

  // WAITS ON THE LINK
  task wait_taken(tb_link_score score, int unsigned bytes, string what);
    int unsigned cycles = 0;
    while ((score.taking == null || score.taking.bytes.size() < bytes) && cycles < WaitCycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    if (cycles == WaitCycles) begin
      tb_log::error($sformatf("%s: %0d bytes of %s not taken after %0d cycles", score.name, bytes, what, WaitCycles));
      $fatal(1, "traffic stopped");
    end
  endtask

  task wait_delivering(tb_link_score score, int unsigned bytes, string what);
    int unsigned cycles = 0;
    while (score.delivering.size() < bytes && cycles < WaitCycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    if (cycles == WaitCycles) begin
      tb_log::error($sformatf("%s: %0d bytes of %s not delivered after %0d cycles", score.name, bytes, what, WaitCycles));
      $fatal(1, "traffic stopped");
    end
  endtask

  // ENGINE RESET ALONE
  // The device model drops the tasks of the old session, because the engine
  // frees every tag, and whatever it has queued still goes out. In the first
  // cycle after the reset the engine takes a read of ID and the given write.
  task reset_engine(bit [15:0] address, bit [31:0] value);
    bit [31:0] id;
    device.forget_tasks();
    fork
      apply_reset(ResetCycles);
      begin
        @(negedge vif.rst_n);
        g_cfg.axi_must_be_idle = 1'b1;
      end
    join
    fork
      regs.write(address, value, 4'hF, 1'b1);
      regs.read(RegId, id, 1'b1);
    join
    tb_log::check(id == IdValue, $sformatf("ID read in the first cycle after reset returned 0x%08x", id));
    repeat (50) @(negedge vif.clk);
    g_cfg.axi_must_be_idle = 1'b0;
    host.submitted = 0;
    model.completions = 0;
    model.finished.delete();
  endtask

  // The old session's packets that the engine takes whole after its reset
  // name tags it no longer holds, so each one is late traffic. New commands
  // are posted only after they have arrived, so that none meets a new tag.
  task wait_old_traffic();
    int unsigned cycles = 0;
    while (!(device.delivered == device.pushed && link.to_host.drained()) && cycles < WaitCycles) begin
      @(negedge vif.clk);
      cycles++;
    end
    tb_log::check(device.delivered == device.pushed && link.to_host.drained(),
                  $sformatf("old packets to the engine still open %0d cycles after its reset", WaitCycles));
    expected_late += int'(link.to_host.packets_delivered - link.to_host.delivered_at_reset);
    tb_log::info($sformatf("%0d packets of the old session reached the engine after its reset", expected_late));
  endtask

  // RECOVERY AND TRAFFIC
  // A command whose Data Out was lost with a link end waits for data that
  // never comes, so software aborts it.
  task abort(tb_cmd cmd);
    void'(model.expect_tm_for(0, TmFunctionAbortTask, cmd));
    host.ring_slot_for(0, TmFunctionAbortTask, cmd);
    wait_completed(cmd);
  endtask

  task traffic(int unsigned count);
    for (int i = 0; i < int'(count); i++) begin
      int unsigned blocks = rng.range(1, 8);
      bit [7:0] lun = 8'(rng.range(0, 3));
      int unsigned response_length = rng.chance(50) ? rng.range(1, 60) : 0;
      host.submit(rng.chance(50) ? host.read10(0, lun, take_lba(blocks), blocks, response_length)
                                 : host.write10(0, lun, take_lba(blocks), blocks, response_length));
    end
  endtask

  // Host bytes of a Data In past the beats the engine took before the link
  // end was reset keep their old values.
  task trim_read(tb_cmd cmd, longint unsigned ended_before);
    int unsigned carried;
    while (link.to_host.packets_ended == ended_before) @(posedge vif.clk);
    carried = link.to_host.last_ended_bytes - HeaderBytes;
    for (int unsigned i = carried; i < cmd.read_data.size(); i++) cmd.read_data[i] = tb_mem::background(cmd.address_of(i));
    tb_log::info($sformatf("Data In ended after %0d of its data bytes", carried));
  endtask

  task check_cuts(int unsigned expected);
    tb_log::check(device.packets_cut == expected && link.to_device.packets_cut == expected,
                  $sformatf("device model dropped %0d cut packets and the link delivered %0d cut beats, expected %0d",
                            device.packets_cut, link.to_device.packets_cut, expected));
  endtask

  // TESTS
  // Engine reset in the middle of an 8 KiB Data Out. Its closed frames reach
  // the device and are ended by a cut beat when the TEST UNIT READY behind
  // them arrives. The command would never complete if it were lost, because
  // CMD_TIMEOUT stays at 0.
  task reset_engine_dout();
    tb_cmd write;
    tb_cmd ready;
    directed_setup();
    device.grant_sizes = '{8192};
    write = host.write10(0, 8'h00, take_lba(2), 2, 40);
    host.submit(write);
    wait_taken(link.to_device, ResetBeat * 8, "the Data Out");
    reset_engine(tb_host::sq_reg(0, QDoorbell), 32'd1);
    regs.expect_read(tb_host::sq_reg(0, QDoorbell), 32'h0, 32'h0FFF, "SQ0_TAIL after a doorbell to a disabled queue");

    directed_setup();
    regs.expect_read(RegCmdTimeout, 32'h0, 32'h7FFF, "CMD_TIMEOUT");
    wait_old_traffic();
    ready = host.test_unit_ready(0, 8'h00, 40);
    host.submit(ready);
    finish(50000);
    tb_log::check(link.to_device.cuts_predicted == 1, $sformatf("%0d cut packets predicted, expected 1", link.to_device.cuts_predicted));
    check_cuts(1);
    link.settle();
  endtask

  // Engine reset in the middle of a 32 KiB Data In. The link end drops the
  // rest of it, and the Response behind it arrives whole as late traffic.
  task reset_engine_din();
    tb_cmd read;
    directed_setup();
    device.din_segment = 32768;
    read = host.read10(0, 8'h00, take_lba(8), 8, 40);
    host.submit(read);
    wait_delivering(link.to_host, ResetBeat * 8, "the Data In");
    reset_engine(tb_host::sq_reg(0, QDoorbell), 32'd1);
    regs.expect_read(tb_host::sq_reg(0, QDoorbell), 32'h0, 32'h0FFF, "SQ0_TAIL after a doorbell to a disabled queue");

    directed_setup();
    wait_old_traffic();
    tb_log::check(link.to_host.packets_ended == 1, $sformatf("%0d packets to the engine ended by its reset, expected 1",
                                                             link.to_host.packets_ended));
    traffic(8);
    finish(400000);
    check_cuts(0);
    link.settle();
  endtask

  // Host-side link end reset in the middle of an 8 KiB Data Out. The engine
  // ends the packet, the device end goes down and cuts what it delivered,
  // and the write is aborted once the link is up again.
  task reset_link_dout();
    tb_cmd write;
    tb_dev_task write_task;
    directed_setup();
    link.write(DeviceEnd, LinkRegCtrl, 32'h3);
    device.grant_sizes = '{8192};
    write = host.write10(0, 8'h00, take_lba(2), 2, 40);
    host.submit(write);
    wait_task(write, write_task);
    wait_taken(link.to_device, ResetBeat * 8, "the Data Out");
    link.reset_end(HostEnd, ResetCycles);
    check_cuts(1);
    tb_log::check(write_task.received == 0, $sformatf("device took %0d bytes of a Data Out that was cut", write_task.received));

    abort(write);
    traffic(8);
    finish(400000);
  endtask

  // Host-side link end reset in the middle of a 32 KiB Data In. The engine
  // ends it as cut short with error 0x15, and the Response that the device
  // sends once the link is up completes the read.
  task reset_link_din();
    tb_cmd read;
    tb_dev_task read_task;
    directed_setup();
    link.write(DeviceEnd, LinkRegCtrl, 32'h3);
    device.din_segment = 32768;
    read = host.read10(0, 8'h00, take_lba(8), 8, 40);
    read.expected_error = 8'h15;
    host.submit(read);
    wait_task(read, read_task);
    wait_delivering(link.to_host, ResetBeat * 8, "the Data In");
    fork
      trim_read(read, link.to_host.packets_ended);
    join_none
    link.reset_end(HostEnd, ResetCycles);
    wait_completed(read);
    expect_log(8'h15, read_task.tag, 1, 1, "a Data In ended by a reset of the link end");

    traffic(8);
    finish(400000);
    check_cuts(0);
  endtask

  // Each block reset in turn while traffic runs, with a write and a read in
  // the first cycle after each reset: the engine while a 16 KiB write sends
  // its first Data Out, then the host-side link end while a 16 KiB read
  // sends its Data In.
  task reset_first_cycle();
    tb_cmd write;
    tb_cmd read;
    tb_dev_task read_task;
    directed_setup();
    link.write(DeviceEnd, LinkRegCtrl, 32'h3);
    device.grant_sizes = '{16384};
    write = host.write10(0, 8'h01, take_lba(4), 4, 24);
    host.submit(write);
    wait_taken(link.to_device, 800, "the first Data Out");
    reset_engine(RegTagLimit, 32'd5);
    regs.expect_read(RegTagLimit, 32'd5, 32'h1FF, "TAG_LIMIT written in the first cycle after reset");

    set_limits(8, 4096, 2);
    host.setup_cq(0, 16, 1'b0);
    host.setup_sq(0, 0, 16);
    host.enable();
    host.start_service();
    wait_old_traffic();
    traffic(6);
    host.wait_idle(400000);
    link.settle();

    device.din_segment = 16384;
    read = host.read10(0, 8'h02, take_lba(4), 4, 24);
    read.expected_error = 8'h15;
    host.submit(read);
    wait_task(read, read_task);
    wait_delivering(link.to_host, 800, "the Data In");
    fork
      trim_read(read, link.to_host.packets_ended);
    join_none
    link.reset_end(HostEnd, 3);
    wait_completed(read);
    expect_log(8'h15, read_task.tag, 1, 1, "a Data In ended by a reset of the link end");
    traffic(6);
    finish(400000);
    check_cuts(1);
  endtask
endclass
