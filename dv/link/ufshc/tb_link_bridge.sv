module tb_link_bridge #(
    parameter int unsigned Latency = 64
) (
    input  logic        clk_i,

    // Engine side
    input  logic [63:0] host_tx_data_i,
    input  logic [7:0]  host_tx_keep_i,
    input  logic        host_tx_last_i,
    input  logic        host_tx_valid_i,
    output logic        host_tx_ready_o,
    output logic [63:0] host_rx_data_o,
    output logic [7:0]  host_rx_keep_o,
    output logic        host_rx_last_o,
    output logic        host_rx_valid_o,
    input  logic        host_rx_ready_i,
    input  logic        host_run_i,
    output logic        host_run_o,

    // Device model side
    output logic [63:0] device_tx_data_o,
    output logic [7:0]  device_tx_keep_o,
    output logic        device_tx_last_o,
    output logic        device_tx_valid_o,
    input  logic        device_tx_ready_i,
    input  logic [63:0] device_rx_data_i,
    input  logic [7:0]  device_rx_keep_i,
    input  logic        device_rx_last_i,
    input  logic        device_rx_valid_i,
    output logic        device_rx_ready_o
);
  import mo_link_pkg::*;
  import tb_top_pkg::tb_log;
  import tb_link_ufshc_pkg::*;

  localparam int unsigned Sides = 2;
  localparam int unsigned BufWords = MoLinkDefaultCfg.BufWords;
  localparam int unsigned RegTimeout = 2000;
  localparam int unsigned UpTimeout = 40000;
  localparam int unsigned AfcTimeout = 4 * Latency + 200;
  localparam int unsigned DrainTimeout = 60000;
  localparam logic [31:0] WatchedCauses = (32'h1 << CauseDown) | (32'h1 << CauseProtocol) | (32'h1 << CauseDiscard);
  localparam logic [31:0] SessionCauses = (32'h1 << CauseInit) | (32'h1 << CauseUp);
  localparam logic [31:0] NoiseCauses = (32'h1 << CauseRxError) | (32'h1 << CauseCtrlError) | (32'h1 << CauseDiscard);
  localparam int unsigned SettleTimeout = 20000;

  typedef logic [31:0] counters_t[NumCounters];

  // Side 0 faces the engine and side 1 the device model.
  logic bench_rst_n;                         // channels and scoreboard
  logic end_rst_n[Sides];                    // each link end alone
  logic end_run[Sides];
  axil_req_t axil_req[Sides];
  axil_rsp_t axil_rsp[Sides];
  logic irq[Sides];
  bit up;
  longint unsigned cycle;

  logic [63:0] phy_tx_data[Sides];
  logic phy_tx_ctrl[Sides];
  logic phy_tx_valid[Sides];
  logic phy_tx_ready[Sides];
  logic [63:0] phy_rx_data[Sides];
  logic phy_rx_ctrl[Sides];
  logic phy_rx_err[Sides];
  logic phy_rx_valid[Sides];

  // SETTINGS
  int unsigned max_payload = 256;
  int unsigned afc_frames = 4;
  int unsigned nac_timer = 512;
  int unsigned replay_timer = 1024;
  int unsigned replay_limit = 4;
  int unsigned ready_low_percent = 0;
  bit errors_on;
  int unsigned fault_ppm = 150;              // corrupted and dropped words, per million each
  int unsigned frame_one_in = 100;           // data frames, one in this many corrupted

  tb_link_score to_device = new("link to device");
  tb_link_score to_host = new("link to engine");

  // RESET BOOKKEEPING
  bit irq_quiet;                             // causes are expected until the next settle
  bit restarted;                             // a link end was reset, so a new session runs
  bit end_was_reset[Sides];
  logic [31:0] cause_must[Sides];
  logic [31:0] cause_may[Sides];
  int unsigned settled_discards[3];          // scoreboard discard tallies at the last settle
  int unsigned tx_base[Sides];               // engine-caused TX_DISCARDS before each end's last reset

  // An edge on the reset is needed for the ends to take it, so it starts high
  // for a moment.
  initial begin
    bench_rst_n = 1'b1;
    for (int side = 0; side < Sides; side++) begin
      end_rst_n[side] = 1'b1;
      axil_req[side] = '0;
      cause_must[side] = '0;
      cause_may[side] = '0;
    end
    #1 bench_rst_n = 1'b0;
    for (int side = 0; side < Sides; side++) end_rst_n[side] = 1'b0;
    void'($value$plusargs("LINK_MAX_PAYLOAD=%d", max_payload));
    void'($value$plusargs("LINK_AFC_FRAMES=%d", afc_frames));
    void'($value$plusargs("LINK_NAC_TIMER=%d", nac_timer));
    void'($value$plusargs("LINK_REPLAY_TIMER=%d", replay_timer));
    void'($value$plusargs("LINK_REPLAY_LIMIT=%d", replay_limit));
    void'($value$plusargs("LINK_READY_LOW=%d", ready_low_percent));
    errors_on = $test$plusargs("LINK_ERRORS");
    void'($value$plusargs("LINK_FAULT_PPM=%d", fault_ppm));
    void'($value$plusargs("LINK_FRAME_ONE_IN=%d", frame_one_in));
    to_device.max_payload = max_payload;
    to_host.max_payload = max_payload;
  end

  // LINK ENDS
  mo_link u_link_host (
    .clk_i(clk_i),
    .rst_ni(end_rst_n[0]),
    .axil_req_i(axil_req[0]),
    .axil_rsp_o(axil_rsp[0]),
    .irq_o(irq[0]),
    .up_tx_data_i(host_tx_data_i),
    .up_tx_keep_i(host_tx_keep_i),
    .up_tx_last_i(host_tx_last_i),
    .up_tx_valid_i(host_tx_valid_i),
    .up_tx_ready_o(host_tx_ready_o),
    .up_rx_data_o(host_rx_data_o),
    .up_rx_keep_o(host_rx_keep_o),
    .up_rx_last_o(host_rx_last_o),
    .up_rx_valid_o(host_rx_valid_o),
    .up_rx_ready_i(host_rx_ready_i),
    .up_run_o(end_run[0]),
    .up_run_i(host_run_i),
    .phy_tx_data_o(phy_tx_data[0]),
    .phy_tx_ctrl_o(phy_tx_ctrl[0]),
    .phy_tx_valid_o(phy_tx_valid[0]),
    .phy_tx_ready_i(phy_tx_ready[0]),
    .phy_rx_data_i(phy_rx_data[0]),
    .phy_rx_ctrl_i(phy_rx_ctrl[0]),
    .phy_rx_err_i(phy_rx_err[0]),
    .phy_rx_valid_i(phy_rx_valid[0])
  );

  mo_link u_link_device (
    .clk_i(clk_i),
    .rst_ni(end_rst_n[1]),
    .axil_req_i(axil_req[1]),
    .axil_rsp_o(axil_rsp[1]),
    .irq_o(irq[1]),
    .up_tx_data_i(device_rx_data_i),
    .up_tx_keep_i(device_rx_keep_i),
    .up_tx_last_i(device_rx_last_i),
    .up_tx_valid_i(device_rx_valid_i),
    .up_tx_ready_o(device_rx_ready_o),
    .up_rx_data_o(device_tx_data_o),
    .up_rx_keep_o(device_tx_keep_o),
    .up_rx_last_o(device_tx_last_o),
    .up_rx_valid_o(device_tx_valid_o),
    .up_rx_ready_i(device_tx_ready_i),
    .up_run_o(end_run[1]),
    .up_run_i(1'b1),
    .phy_tx_data_o(phy_tx_data[1]),
    .phy_tx_ctrl_o(phy_tx_ctrl[1]),
    .phy_tx_valid_o(phy_tx_valid[1]),
    .phy_tx_ready_i(phy_tx_ready[1]),
    .phy_rx_data_i(phy_rx_data[1]),
    .phy_rx_ctrl_i(phy_rx_ctrl[1]),
    .phy_rx_err_i(phy_rx_err[1]),
    .phy_rx_valid_i(phy_rx_valid[1])
  );

  // CHANNELS
  tb_link_channel #(
    .Latency(Latency),
    .Stream(1)
  ) u_channel_down (
    .clk_i(clk_i),
    .rst_ni(bench_rst_n),
    .in_data_i(phy_tx_data[0]),
    .in_ctrl_i(phy_tx_ctrl[0]),
    .in_valid_i(phy_tx_valid[0]),
    .in_ready_o(phy_tx_ready[0]),
    .out_data_o(phy_rx_data[1]),
    .out_ctrl_o(phy_rx_ctrl[1]),
    .out_err_o(phy_rx_err[1]),
    .out_valid_o(phy_rx_valid[1])
  );

  tb_link_channel #(
    .Latency(Latency),
    .Stream(2)
  ) u_channel_up (
    .clk_i(clk_i),
    .rst_ni(bench_rst_n),
    .in_data_i(phy_tx_data[1]),
    .in_ctrl_i(phy_tx_ctrl[1]),
    .in_valid_i(phy_tx_valid[1]),
    .in_ready_o(phy_tx_ready[1]),
    .out_data_o(phy_rx_data[0]),
    .out_ctrl_o(phy_rx_ctrl[0]),
    .out_err_o(phy_rx_err[0]),
    .out_valid_o(phy_rx_valid[0])
  );

  assign host_run_o = end_run[0];

  always @(posedge clk_i) cycle++;

  // PACKET SCOREBOARD
  // A beat counts only at a port whose link end is out of reset. The engine's
  // run output falls with its reset, and a link end's reset is seen here, so
  // the scoreboard applies the rules of a reset of either block alone.
  bit engine_running;
  bit end_running[Sides];

  always @(posedge clk_i) begin
    if (bench_rst_n) begin
      if (end_rst_n[0] && host_tx_valid_i && host_tx_ready_o) to_device.take(host_tx_data_i, host_tx_keep_i, host_tx_last_i);
      if (end_rst_n[1] && device_tx_valid_o && device_tx_ready_i) begin
        if (to_device.delivering.size() == 0 && !(device_tx_last_o && device_tx_keep_o == 8'h00)) check_header(device_tx_data_o);
        to_device.deliver(device_tx_data_o, device_tx_keep_o, device_tx_last_o);
      end
      if (end_rst_n[1] && device_rx_valid_i && device_rx_ready_o) to_host.take(device_rx_data_i, device_rx_keep_i, device_rx_last_i);
      if (end_rst_n[0] && host_rx_valid_o && host_rx_ready_i) to_host.deliver(host_rx_data_o, host_rx_keep_o, host_rx_last_o);

      // Engine reset alone
      if (engine_running && host_run_i !== 1'b1) begin
        irq_quiet = 1'b1;
        to_device.sender_side_reset();
        to_host.receiver_side_reset(1'b1);
        tb_log::info($sformatf("link: engine reset at cycle %0d, %0d packets cut towards the device, %0d ended towards the engine",
                               cycle, to_device.cuts_predicted, to_host.packets_ended));
      end
      engine_running = host_run_i === 1'b1;

      // Link end reset alone
      for (int side = 0; side < Sides; side++) begin
        if (end_running[side] && !end_rst_n[side]) begin
          restarted = 1'b1;
          end_was_reset[side] = 1'b1;
          tx_base[side] = side == 0 ? to_device.sender_discards : to_host.sender_discards;
          if (side == 0) begin
            to_device.sender_end_reset();
            to_host.receiver_end_reset();
          end else begin
            to_host.sender_end_reset();
            to_device.receiver_end_reset();
          end
          to_device.new_session();
          to_host.new_session();
        end
        end_running[side] = end_rst_n[side];
      end

      // The peer of a reset end takes no first beat from its going down to
      // its coming up, and its DOWN cause marks that moment.
      if (to_host.opening_uncertain && irq[1] === 1'b1) to_host.opening_uncertain = 1'b0;
      if (to_device.opening_uncertain && irq[0] === 1'b1) to_device.opening_uncertain = 1'b0;
    end
  end

  // No data beat may reach the device model as a header. The first beat of
  // every packet it receives holds a host-to-device type, no flag above bit 1
  // and zero in bytes 5 to 7.
  function automatic void check_header(logic [63:0] data);
    if (!(data[7:0] inside {8'h00, 8'h01, 8'h02, 8'h04, 8'h06}) || data[15:10] != 6'h0 || data[63:40] != 24'h0)
      tb_log::error($sformatf("link to device: packet %0d starts with 0x%016x, which is no UPIU header",
                              to_device.packets_delivered + to_device.packets_cut, data));
  endfunction

  // The watched causes are enabled at bring-up, so the interrupt must stay
  // low for as long as the link carries the test, apart from the causes that
  // a reset of one block is expected to set.
  always @(posedge clk_i) begin
    if (up && !irq_quiet) begin
      for (int side = 0; side < Sides; side++)
        if (irq[side] !== 1'b0)
          tb_log::error($sformatf("link %0d: interrupt raised while carrying traffic (down, protocol error or discard)", side));
    end
  end

  // REGISTER ACCESS
  // Requests change at the falling edge and are sampled at the rising edge.
  task automatic reg_write(int side, logic [AxilAddrWidth-1:0] address, logic [31:0] value, input bit now = 1'b0);
    int unsigned cycle = 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_done = 1'b0;
    if (!now) @(negedge clk_i);
    axil_req[side].aw.addr = address;
    axil_req[side].aw.prot = 3'b000;
    axil_req[side].w.data = value;
    axil_req[side].w.strb = 4'hF;
    axil_req[side].aw_valid = 1'b1;
    axil_req[side].w_valid = 1'b1;
    axil_req[side].b_ready = 1'b1;
    while (!b_done) begin
      @(posedge clk_i);
      if (axil_rsp[side].b_valid) begin
        if (!aw_done || !w_done) tb_log::error($sformatf("link %0d: write response before the write was taken", side));
        tb_log::check(axil_rsp[side].b_resp == 2'b00,
                      $sformatf("link %0d: write 0x%03x answered 0x%0x, expected OKAY", side, address, axil_rsp[side].b_resp));
        b_done = 1'b1;
      end
      if (axil_req[side].aw_valid && axil_rsp[side].aw_ready) aw_done = 1'b1;
      if (axil_req[side].w_valid && axil_rsp[side].w_ready) w_done = 1'b1;
      @(negedge clk_i);
      axil_req[side].aw_valid = !aw_done;
      axil_req[side].w_valid = !w_done;
      axil_req[side].b_ready = !b_done;
      if (++cycle > RegTimeout) begin
        tb_log::error($sformatf("link %0d: write 0x%03x not finished after %0d cycles", side, address, RegTimeout));
        break;
      end
    end
    axil_req[side].aw_valid = 1'b0;
    axil_req[side].w_valid = 1'b0;
    axil_req[side].b_ready = 1'b0;
  endtask

  task automatic reg_read(int side, logic [AxilAddrWidth-1:0] address, output logic [31:0] value, input bit now = 1'b0);
    int unsigned cycle = 0;
    bit ar_done = 1'b0;
    bit r_done = 1'b0;
    value = 'x;
    if (!now) @(negedge clk_i);
    axil_req[side].ar.addr = address;
    axil_req[side].ar.prot = 3'b000;
    axil_req[side].ar_valid = 1'b1;
    axil_req[side].r_ready = 1'b1;
    while (!r_done) begin
      @(posedge clk_i);
      if (axil_rsp[side].r_valid) begin
        if (!ar_done) tb_log::error($sformatf("link %0d: read data before the read was taken", side));
        tb_log::check(axil_rsp[side].r_resp == 2'b00,
                      $sformatf("link %0d: read 0x%03x answered 0x%0x, expected OKAY", side, address, axil_rsp[side].r_resp));
        value = axil_rsp[side].r_data;
        r_done = 1'b1;
      end
      if (axil_req[side].ar_valid && axil_rsp[side].ar_ready) ar_done = 1'b1;
      @(negedge clk_i);
      axil_req[side].ar_valid = !ar_done;
      axil_req[side].r_ready = !r_done;
      if (++cycle > RegTimeout) begin
        tb_log::error($sformatf("link %0d: read 0x%03x not finished after %0d cycles", side, address, RegTimeout));
        break;
      end
    end
    axil_req[side].ar_valid = 1'b0;
    axil_req[side].r_ready = 1'b0;
  endtask

  task automatic expect_read(int side, logic [AxilAddrWidth-1:0] address, logic [31:0] expected, logic [31:0] mask,
                             string what);
    logic [31:0] value;
    reg_read(side, address, value);
    tb_log::check((value & mask) === (expected & mask),
                  $sformatf("link %0d: %s reads 0x%08x, expected 0x%08x under mask 0x%08x", side, what, value, expected, mask));
  endtask

  task automatic read_counters(int side, output counters_t values);
    for (int i = 0; i < NumCounters; i++) reg_read(side, RegCounterBase + AxilAddrWidth'(4 * i), values[i]);
  endtask

  // BRING-UP
  // Both ends leave reset, take their settings and are enabled, and the test
  // starts once both report Up. Channel faults start only then, so bring-up
  // takes the same few round trips in every test.
  task automatic bring_up();
    logic [31:0] ids[Sides];

    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    bench_rst_n = 1'b1;
    for (int side = 0; side < Sides; side++) end_rst_n[side] = 1'b1;

    // The first cycle after reset takes a read on each end.
    fork
      reg_read(0, RegId, ids[0], 1'b1);
      reg_read(1, RegId, ids[1], 1'b1);
    join
    for (int side = 0; side < Sides; side++)
      tb_log::check(ids[side] == LinkIdValue, $sformatf("link %0d: ID read in the first cycle after reset returned 0x%08x", side, ids[side]));

    for (int side = 0; side < Sides; side++) begin
      expect_read(side, RegVersion, LinkVersionValue, 32'hFFFF_FFFF, "VERSION");
      expect_read(side, RegCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL");
      expect_read(side, RegStatus, 32'h0, 32'hFFFF_FFFF, "STATUS");
      expect_read(side, RegMaxPayload, 32'd256, 32'hFFFF_FFFF, "MAX_PAYLOAD");
      reg_write(side, RegMaxPayload, max_payload);
      configure(side);
    end

    u_channel_down.ready_low_percent = ready_low_percent;
    u_channel_up.ready_low_percent = ready_low_percent;
    reg_write(0, RegCtrl, 32'h1);
    reg_write(1, RegCtrl, 32'h1);
    wait_up();

    for (int side = 0; side < Sides; side++) begin
      expect_read(side, RegIntCause, SessionCauses, 32'hFF, "INT_CAUSE after bring-up");
      reg_write(side, RegIntCause, 32'hFF);
      expect_read(side, RegIntCause, 32'h0, 32'hFF, "INT_CAUSE after it was cleared");
      expect_read(side, RegSeq, 32'h0, 32'h00FF_FFFF, "SEQ after bring-up");
      expect_read(side, RegCredit, {16'(BufWords), 16'(BufWords)}, 32'hFFFF_FFFF, "CREDIT after bring-up");
      expect_read(side, RegPeer, BufWords, 32'hFFFF, "PEER");
    end

    if (errors_on) begin
      u_channel_down.corrupt_ppm = fault_ppm;
      u_channel_down.drop_ppm = fault_ppm;
      u_channel_down.ctrl_flip_ppm = fault_ppm / 4;
      u_channel_down.symbol_ppm = fault_ppm / 4;
      u_channel_down.frame_one_in = frame_one_in;
      u_channel_up.corrupt_ppm = fault_ppm;
      u_channel_up.drop_ppm = fault_ppm;
      u_channel_up.ctrl_flip_ppm = fault_ppm / 4;
      u_channel_up.symbol_ppm = fault_ppm / 4;
      u_channel_up.frame_one_in = frame_one_in;
    end
    up = 1'b1;
    tb_log::info($sformatf("links up at cycle %0d, MAX_PAYLOAD %0d, AFC_FRAMES %0d, NAC_TIMER %0d, REPLAY_TIMER %0d, channel faults %s",
                           cycle, max_payload, afc_frames, nac_timer, replay_timer, errors_on ? "on" : "off"));
  endtask

  // MAX_PAYLOAD is written first by the caller.
  task automatic configure(int side);
    reg_write(side, RegAfcFrames, afc_frames);
    reg_write(side, RegNacTimer, nac_timer);
    reg_write(side, RegReplayTimer, replay_timer);
    reg_write(side, RegReplayLimit, replay_limit);
    reg_write(side, RegIntEnable, WatchedCauses);
    expect_read(side, RegMaxPayload, max_payload, 32'h1FF, "MAX_PAYLOAD");
    expect_read(side, RegAfcFrames, afc_frames, 32'h1F, "AFC_FRAMES");
    expect_read(side, RegNacTimer, nac_timer, 32'hFFFF, "NAC_TIMER");
    expect_read(side, RegReplayTimer, replay_timer, 32'hFFFF, "REPLAY_TIMER");
    expect_read(side, RegReplayLimit, replay_limit, 32'hF, "REPLAY_LIMIT");
    expect_read(side, RegIntEnable, WatchedCauses, 32'hFF, "INT_ENABLE");
  endtask

  // A fresh session has numbers at 0 and the whole receive buffer as credit.
  // The credit is known only once the AFC that the peer sent on going up has
  // crossed the channel, so it is polled first.
  task automatic wait_up();
    logic [31:0] value;
    longint unsigned start = cycle;
    bit both_up;

    do begin
      both_up = 1'b1;
      for (int side = 0; side < Sides; side++) begin
        reg_read(side, RegStatus, value);
        if (value[1:0] != LinkUp) both_up = 1'b0;
      end
      repeat (16) @(posedge clk_i);
    end while (!both_up && cycle - start < UpTimeout);
    if (!both_up) begin
      tb_log::error($sformatf("links not both Up %0d cycles after they were enabled", UpTimeout));
      $fatal(1, "link bring-up failed");
    end

    start = cycle;
    for (int side = 0; side < Sides; side++)
      do begin
        reg_read(side, RegCredit, value);
        if (value[15:0] == 16'h0) repeat (8) @(posedge clk_i);
      end while (value[15:0] == 16'h0 && cycle - start < AfcTimeout);
    to_device.opening_uncertain = 1'b0;
    to_host.opening_uncertain = 1'b0;
  endtask

  // RESET OF ONE END
  // The end is reset away from a clock edge and released at a falling edge.
  // In its first cycle it takes a write of INT_ENABLE and a read at once. It
  // is then set up and enabled again, and the peer, which must have
  // AUTO_RESTART set, sees a restarted peer, goes down and comes up with it.
  task automatic restart_end(int side, int unsigned cycles);
    int peer = 1 - side;
    logic [31:0] id;
    logic [31:0] value;

    irq_quiet = 1'b1;
    reg_read(peer, RegCtrl, value);
    tb_log::check(value[1:0] == 2'b11, $sformatf("link %0d: CTRL reads 0x%08x before its peer is reset, expected ENABLE and AUTO_RESTART", peer, value));
    @(posedge clk_i);
    #1 end_rst_n[side] = 1'b0;
    repeat (cycles) @(posedge clk_i);
    @(negedge clk_i);
    end_rst_n[side] = 1'b1;
    tb_log::info($sformatf("link %0d: reset for %0d cycles, released at cycle %0d", side, cycles, cycle));

    fork
      reg_write(side, RegIntEnable, WatchedCauses, 1'b1);
      reg_read(side, RegId, id, 1'b1);
    join
    tb_log::check(id == LinkIdValue, $sformatf("link %0d: ID read in the first cycle after reset returned 0x%08x", side, id));
    expect_read(side, RegIntEnable, WatchedCauses, 32'hFF, "INT_ENABLE written in the first cycle after reset");
    expect_read(side, RegMaxPayload, 32'd256, 32'hFFFF_FFFF, "MAX_PAYLOAD after reset");
    expect_read(side, RegCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL after reset");
    expect_read(side, RegStatus, 32'h0, 32'hFFFF_FFFF, "STATUS after reset");
    // Words that reach an end in Down are dropped and may be counted, so
    // only the counters that Down leaves alone are checked.
    for (int i = 0; i < NumCounters; i++)
      if (i inside {CntFramesSent, CntFramesReplayed, CntReplays, CntFramesReceived, CntNacsSent, CntNacsReceived, CntAfcsSent,
                    CntAfcsReceived, CntProtocolErrors, CntTxDiscards})
        expect_read(side, RegCounterBase + AxilAddrWidth'(4 * i), 32'h0, 32'hFFFF_FFFF, $sformatf("counter %0d after reset", i));
    reg_write(side, RegMaxPayload, max_payload);
    configure(side);
    reg_write(side, RegCtrl, 32'h1);
    wait_up();

    expect_read(peer, RegStatus, {25'h0, 3'd2, 2'b00, LinkUp}, 32'h0000_0073, "STATUS of the peer after its restart");
    cause_must[side] |= SessionCauses;
    cause_may[side] |= NoiseCauses;
    cause_must[peer] |= SessionCauses | (32'h1 << CauseDown);
    cause_may[peer] |= NoiseCauses | (32'h1 << CauseReplay);
    settle_causes();
  endtask

  // Ends the stretch in which causes were expected. Once no packet open at
  // a reset is still being taken, each end's INT_CAUSE must hold the causes
  // that the resets predict, and it is then cleared.
  task automatic settle_causes();
    int unsigned discards[3];
    logic [31:0] value;
    longint unsigned start = cycle;

    while (((to_device.taking != null && !to_device.taking.certain) || (to_host.taking != null && !to_host.taking.certain))
           && cycle - start < SettleTimeout)
      @(posedge clk_i);
    repeat (16) @(posedge clk_i);

    discards = '{to_device.sender_discards, to_host.receiver_discards, to_device.receiver_discards};
    if (discards[0] != settled_discards[0] || discards[1] != settled_discards[1]) cause_must[0] |= 32'h1 << CauseDiscard;
    if (discards[2] != settled_discards[2]) cause_must[1] |= 32'h1 << CauseDiscard;
    settled_discards = discards;

    for (int side = 0; side < Sides; side++) begin
      reg_read(side, RegIntCause, value);
      tb_log::check((value[7:0] & cause_must[side][7:0]) == cause_must[side][7:0]
                    && (value[7:0] & ~(cause_must[side][7:0] | cause_may[side][7:0])) == 8'h0,
                    $sformatf("link %0d: INT_CAUSE reads 0x%02x, expected 0x%02x and any of 0x%02x", side, value[7:0],
                              cause_must[side][7:0], cause_may[side][7:0]));
      reg_write(side, RegIntCause, 32'hFF);
      cause_must[side] = '0;
      cause_may[side] = '0;
    end
    irq_quiet = 1'b0;
  endtask

  // END OF TEST
  // Once the last packets are delivered and acknowledged, the counters and
  // sequence numbers follow from the packets that were carried. After a link
  // end was reset, the sequence numbers and credit cover the new session, and
  // only the counters of the end that was reset follow exactly.
  task automatic finish_check();
    logic [31:0] status[Sides];
    logic [31:0] credit[Sides];
    counters_t counters[Sides];
    longint unsigned frames[Sides];
    longint unsigned charges[Sides];
    int unsigned tx_discards[Sides];
    int unsigned rx_discards[Sides];
    longint unsigned start = cycle;
    bit quiet;

    do begin
      quiet = to_device.drained() && to_host.drained();
      for (int side = 0; side < Sides; side++) begin
        reg_read(side, RegStatus, status[side]);
        reg_read(side, RegCredit, credit[side]);
        if (status[side][23:8] != 16'h0 || credit[side][15:0] != 16'(BufWords)) quiet = 1'b0;
      end
      repeat (60) @(posedge clk_i);
    end while (!quiet && cycle - start < DrainTimeout);
    tb_log::check(quiet, $sformatf("links not idle %0d cycles after the test: %0d and %0d packets still expected, STATUS 0x%08x and 0x%08x, CREDIT 0x%08x and 0x%08x",
                                   DrainTimeout, to_device.pending.size(), to_host.pending.size(), status[0], status[1], credit[0], credit[1]));
    to_device.forget_lost();
    to_host.forget_lost();
    up = 1'b0;
    tb_log::check(tb_top_pkg::g_device.packets_cut == to_device.packets_cut,
                  $sformatf("device model dropped %0d packets as cut short, the link cut %0d", tb_top_pkg::g_device.packets_cut,
                            to_device.packets_cut));

    frames[0] = to_device.frames_expected;
    frames[1] = to_host.frames_expected;
    charges[0] = to_device.charges;
    charges[1] = to_host.charges;
    tx_discards = '{to_device.sender_discards, to_host.sender_discards};
    rx_discards = '{to_host.receiver_discards, to_device.receiver_discards};
    for (int side = 0; side < Sides; side++) read_counters(side, counters[side]);

    for (int side = 0; side < Sides; side++) begin
      int peer = 1 - side;
      bit exact = !restarted || (end_was_reset[side] && !end_was_reset[peer]);
      expect_read(side, RegStatus, 32'h0000_0002, restarted ? 32'h00FF_FF03 : errors_on ? 32'h00FF_FF73 : 32'h0FFF_FF73,
                  "STATUS at the end");
      expect_read(side, RegSeq, {8'h0, 8'(frames[peer]), 8'(frames[side]), 8'(frames[side])}, 32'h00FF_FFFF, "SEQ at the end");
      expect_read(side, RegCredit, {16'(BufWords + charges[peer]), 16'(BufWords)}, 32'hFFFF_FFFF, "CREDIT at the end");
      expect_read(side, RegIntCause, 32'h0, WatchedCauses, "INT_CAUSE at the end");

      tb_log::check(exact ? counters[side][CntFramesSent] == 32'(frames[side]) : counters[side][CntFramesSent] >= 32'(frames[side]),
                    $sformatf("link %0d: FRAMES_SENT %0d, expected %s%0d", side, counters[side][CntFramesSent], exact ? "" : "at least ",
                              frames[side]));
      tb_log::check(exact ? counters[side][CntFramesReceived] == 32'(frames[peer])
                          : counters[side][CntFramesReceived] >= 32'(frames[peer]),
                    $sformatf("link %0d: FRAMES_RECEIVED %0d, expected %s%0d", side, counters[side][CntFramesReceived],
                              exact ? "" : "at least ", frames[peer]));
      tb_log::check(counters[side][CntAfcsSent] > 0 && counters[side][CntAfcsReceived] > 0,
                    $sformatf("link %0d: %0d AFCs sent and %0d received", side, counters[side][CntAfcsSent], counters[side][CntAfcsReceived]));
      tb_log::check(counters[side][CntProtocolErrors] == 32'h0,
                    $sformatf("link %0d: PROTOCOL_ERRORS reads %0d, expected 0", side, counters[side][CntProtocolErrors]));

      // Discards come only from the resets of the test.
      if (!restarted) begin
        tb_log::check(counters[side][CntTxDiscards] == tx_discards[side],
                      $sformatf("link %0d: TX_DISCARDS reads %0d, expected %0d", side, counters[side][CntTxDiscards], tx_discards[side]));
        tb_log::check(counters[side][CntRxDiscards] == rx_discards[side],
                      $sformatf("link %0d: RX_DISCARDS reads %0d, expected %0d", side, counters[side][CntRxDiscards], rx_discards[side]));
        tb_log::check(counters[peer][CntNacsReceived] <= counters[side][CntNacsSent],
                      $sformatf("link %0d: %0d NACs received of %0d sent", peer, counters[peer][CntNacsReceived], counters[side][CntNacsSent]));
      end else if (end_was_reset[side]) begin
        tb_log::check(counters[side][CntTxDiscards] == tx_discards[side] - tx_base[side],
                      $sformatf("link %0d: TX_DISCARDS reads %0d since its reset, expected %0d", side,
                                counters[side][CntTxDiscards], tx_discards[side] - tx_base[side]));
      end
      for (int i = 0; i < NumCounters; i++) begin
        bit must_be_zero = !errors_on && !restarted && i inside {CntFramesReplayed, CntReplays, CntCrcErrors, CntFrameErrors,
                                                                 CntSeqErrors, CntDuplicates, CntCtrlErrors, CntNacsSent,
                                                                 CntNacsReceived};
        if (must_be_zero)
          tb_log::check(counters[side][i] == 32'h0,
                        $sformatf("link %0d: counter 0x%03x reads %0d, expected 0", side, RegCounterBase + 4 * i, counters[side][i]));
      end
    end

    // Every frame corrupted by a channel must have been seen and replayed.
    if (errors_on) begin
      check_recovery(0, u_channel_down.frames_corrupted, counters[0], counters[1]);
      check_recovery(1, u_channel_up.frames_corrupted, counters[1], counters[0]);
      tb_log::check(u_channel_down.frames_corrupted + u_channel_up.frames_corrupted > 0,
                    "no data frame was corrupted in a test with channel faults");
    end

    report(to_device, u_channel_down.words_in, u_channel_down.frames_corrupted, u_channel_down.words_corrupted,
           u_channel_down.words_dropped, u_channel_down.ctrl_flips + u_channel_down.symbol_errors, counters[0], counters[1]);
    report(to_host, u_channel_up.words_in, u_channel_up.frames_corrupted, u_channel_up.words_corrupted,
           u_channel_up.words_dropped, u_channel_up.ctrl_flips + u_channel_up.symbol_errors, counters[1], counters[0]);
  endtask

  function automatic void check_recovery(int side, longint unsigned corrupted, counters_t sender, counters_t receiver);
    longint unsigned seen = receiver[CntCrcErrors] + receiver[CntFrameErrors] + receiver[CntSeqErrors] + receiver[CntCtrlErrors];
    if (corrupted == 0) return;
    tb_log::check(sender[CntReplays] > 0 && sender[CntFramesReplayed] > 0,
                  $sformatf("link %0d: %0d frames corrupted on the way out and %0d replays", side, corrupted, sender[CntReplays]));
    tb_log::check(seen > 0, $sformatf("link %0d: %0d frames corrupted on the way in and no receive error counted", 1 - side, corrupted));
  endfunction

  function automatic void report(tb_link_score score, longint unsigned words, longint unsigned frames_corrupted,
                                 longint unsigned words_corrupted, longint unsigned dropped, longint unsigned flagged,
                                 counters_t sender, counters_t receiver);
    tb_log::info($sformatf("%s: %0d packets, %0d bytes, %0d frames in %0d words", score.name, score.packets_delivered,
                           score.bytes_delivered, score.frames_expected, words));
    if (score.packets_cut + score.packets_ended + score.packets_lost > 0)
      tb_log::info($sformatf("%s: %0d packets cut short, %0d ended by a reset of the receiving side, %0d lost", score.name,
                             score.packets_cut, score.packets_ended, score.packets_lost));
    tb_log::info($sformatf("%s: channel corrupted %0d frames and %0d words, dropped %0d, flagged or flipped %0d",
                           score.name, frames_corrupted, words_corrupted, dropped, flagged));
    tb_log::info($sformatf("%s: %0d replays of %0d frames, %0d NACs, %0d CRC, %0d frame, %0d sequence and %0d control errors, %0d duplicates",
                           score.name, sender[CntReplays], sender[CntFramesReplayed], receiver[CntNacsSent], receiver[CntCrcErrors],
                           receiver[CntFrameErrors], receiver[CntSeqErrors], receiver[CntCtrlErrors], receiver[CntDuplicates]));
  endfunction

  // TEST ACCESS
  class bridge_access extends tb_link_access;
    virtual task reset_end(int side, int unsigned cycles);
      restart_end(side, cycles);
    endtask

    virtual task settle();
      settle_causes();
    endtask

    virtual task read(int side, logic [11:0] address, output logic [31:0] value);
      reg_read(side, address, value);
    endtask

    virtual task write(int side, logic [11:0] address, logic [31:0] value);
      reg_write(side, address, value);
    endtask
  endclass

  initial begin
    bridge_access access;
    access = new();
    access.to_device = to_device;
    access.to_host = to_host;
    g_link = access;
  end

  function automatic bit runs_test(string name);
    return tb_link_bridge_tests::owns(name);
  endfunction

  function automatic tb_top_pkg::tb_tests make_tests(virtual tb_ctl_if vif, longint unsigned seed);
    tb_link_bridge_tests tests;
    tests = new(vif, seed);
    return tests;
  endfunction

  // PORT ASSERTIONS
  for (genvar side = 0; side < Sides; side++) begin : g_ports
    logic [64:0] phy_word;
    logic [64:0] last_word;
    bit last_held;
    bit was_out_of_reset;
    assign phy_word = {phy_tx_ctrl[side], phy_tx_data[side]};

    // The concurrent form of this check failed in Verilator on cycles where
    // the word was held, so it is checked here by hand.
    always @(posedge clk_i) begin
      if (end_rst_n[side] && last_held && (phy_tx_valid[side] !== 1'b1 || phy_word !== last_word))
        tb_log::error($sformatf("link %0d: PHY word 0x%017x held without ready became valid %b word 0x%017x, ready %b",
                                side, last_word, phy_tx_valid[side], phy_word, phy_tx_ready[side]));
      last_held = end_rst_n[side] && phy_tx_valid[side] && !phy_tx_ready[side];
      last_word = phy_word;
    end

    // The run output is low in reset and rises at the first edge after it.
    always @(posedge clk_i) begin
      if (bench_rst_n && end_run[side] !== (end_rst_n[side] && was_out_of_reset))
        tb_log::error($sformatf("link %0d: run output %b with reset %b now and %b at the last edge", side, end_run[side],
                                end_rst_n[side], was_out_of_reset));
      was_out_of_reset = end_rst_n[side];
    end

    a_reset_quiet :
    assert property (@(posedge clk_i) !end_rst_n[side] |-> !phy_tx_valid[side] && !irq[side] && !axil_rsp[side].aw_ready
                     && !axil_rsp[side].w_ready && !axil_rsp[side].b_valid && !axil_rsp[side].ar_ready && !axil_rsp[side].r_valid)
    else tb_log::error($sformatf("link %0d: a port is active in reset", side));

    a_outputs_known :
    assert property (@(posedge clk_i) disable iff (!end_rst_n[side])
                     !$isunknown({phy_tx_valid[side], irq[side], axil_rsp[side].b_valid, axil_rsp[side].r_valid, end_run[side]}))
    else tb_log::error($sformatf("link %0d: unknown valid, interrupt or run output", side));
  end

  // UPPER STREAM CHECKS
  // No end offers or takes a beat while its run output is low, that is in
  // reset and in the first cycle after it, and neither does the engine. In
  // reset the readys and valids are low. A beat offered to the engine may be
  // withdrawn only while the engine's run output is low.
  bit host_rx_held;
  bit device_tx_held;
  logic [72:0] host_rx_beat;
  logic [72:0] device_tx_beat;

  always @(posedge clk_i) begin
    if (bench_rst_n) begin
      if (!end_rst_n[0] && (host_tx_ready_o !== 1'b0 || host_rx_valid_o !== 1'b0)
          || !end_rst_n[1] && (device_rx_ready_o !== 1'b0 || device_tx_valid_o !== 1'b0))
        tb_log::error("link: an upper stream is active in reset");
      if (end_run[0] !== 1'b1 && (host_rx_valid_o !== 1'b0 || host_tx_valid_i && host_tx_ready_o))
        tb_log::error("link 0: beat offered or taken on an upper stream while its run output is low");
      if (end_run[1] !== 1'b1 && (device_tx_valid_o !== 1'b0 || device_rx_valid_i && device_rx_ready_o))
        tb_log::error("link 1: beat offered or taken on an upper stream while its run output is low");
      if (host_run_i !== 1'b1 && (host_tx_valid_i !== 1'b0 || host_rx_valid_o && host_rx_ready_i))
        tb_log::error("engine: beat offered or taken on a link stream while its run output is low");
      if (end_rst_n[0] && host_rx_held && host_run_i === 1'b1
          && (host_rx_valid_o !== 1'b1 || {host_rx_data_o, host_rx_keep_o, host_rx_last_o} !== host_rx_beat))
        tb_log::error("link: beat to the engine changed or withdrawn before it was taken");
      if (end_rst_n[1] && device_tx_held
          && (device_tx_valid_o !== 1'b1 || {device_tx_data_o, device_tx_keep_o, device_tx_last_o} !== device_tx_beat))
        tb_log::error("link: beat to the device model changed or withdrawn before it was taken");
      if (end_rst_n[0] && $isunknown({host_tx_ready_o, host_rx_valid_o}) || end_rst_n[1] && $isunknown({device_rx_ready_o, device_tx_valid_o}))
        tb_log::error("link: unknown upper ready or valid");
    end
    host_rx_held = end_rst_n[0] && host_run_i === 1'b1 && host_rx_valid_o && !host_rx_ready_i;
    device_tx_held = end_rst_n[1] && device_tx_valid_o && !device_tx_ready_i;
    host_rx_beat = {host_rx_data_o, host_rx_keep_o, host_rx_last_o};
    device_tx_beat = {device_tx_data_o, device_tx_keep_o, device_tx_last_o};
  end
endmodule
