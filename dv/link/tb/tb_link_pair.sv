// Two link ends facing each other over two lossy channels.
module tb_link_pair;
  import tb_link_pkg::*;
  import tb_link_model_pkg::*;

  typedef mo_link_pkg::axil_req_t axil_req_t;
  typedef mo_link_pkg::axil_rsp_t axil_rsp_t;
  typedef byte unsigned bytes_t[$];

  localparam int unsigned Latency = 64;
  localparam int unsigned BufWords = 512;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegMaxPayload = 12'h00C;
  localparam logic [11:0] RegAfcFrames = 12'h010;
  localparam logic [11:0] RegAfcTimer = 12'h014;
  localparam logic [11:0] RegAfcRefresh = 12'h018;
  localparam logic [11:0] RegNacTimer = 12'h01C;
  localparam logic [11:0] RegReplayTimer = 12'h020;
  localparam logic [11:0] RegInitTimer = 12'h024;
  localparam logic [11:0] RegReplayLimit = 12'h028;
  localparam logic [11:0] RegStatus = 12'h030;
  localparam logic [11:0] RegCredit = 12'h034;
  localparam logic [11:0] RegSeq = 12'h038;
  localparam logic [11:0] RegPeer = 12'h03C;
  localparam logic [11:0] RegIntCause = 12'h040;
  localparam logic [11:0] RegIntEnable = 12'h044;
  localparam logic [11:0] RegCounters = 12'h080;

  localparam int unsigned CauseInit = 0;
  localparam int unsigned CauseUp = 1;
  localparam int unsigned CauseDown = 2;
  localparam int unsigned CauseRxError = 3;
  localparam int unsigned CauseCtrlError = 4;
  localparam int unsigned CauseReplay = 5;
  localparam int unsigned CauseProtocol = 6;
  localparam int unsigned CauseDiscard = 7;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic end_rst_n[2] = '{1'b1, 1'b1};  // reset of one end alone
  logic end_reset_n[2];
  longint unsigned cycle;

  always #1 clk = !clk;

  // PORTS OF BOTH ENDS
  axil_req_t        axil_req    [2];
  axil_rsp_t        axil_rsp    [2];
  logic             irq         [2];
  logic      [63:0] up_tx_data  [2];
  logic      [ 7:0] up_tx_keep  [2];
  logic             up_tx_last  [2];
  logic             up_tx_valid [2];
  logic             up_tx_ready [2];
  logic      [63:0] up_rx_data  [2];
  logic      [ 7:0] up_rx_keep  [2];
  logic             up_rx_last  [2];
  logic             up_rx_valid [2];
  logic             up_rx_ready [2];
  logic      [63:0] phy_tx_data [2];
  logic             phy_tx_ctrl [2];
  logic             phy_tx_valid[2];
  logic             phy_tx_ready[2];
  logic      [63:0] phy_rx_data [2];
  logic             phy_rx_ctrl [2];
  logic             phy_rx_err  [2];
  logic             phy_rx_valid[2];

  for (genvar e = 0; e < 2; e++) begin : g_end
    assign end_reset_n[e] = rst_n && end_rst_n[e];

    mo_link u_link (
        .clk_i         (clk),
        .rst_ni        (end_reset_n[e]),
        .axil_req_i    (axil_req[e]),
        .axil_rsp_o    (axil_rsp[e]),
        .irq_o         (irq[e]),
        .up_tx_data_i  (up_tx_data[e]),
        .up_tx_keep_i  (up_tx_keep[e]),
        .up_tx_last_i  (up_tx_last[e]),
        .up_tx_valid_i (up_tx_valid[e]),
        .up_tx_ready_o (up_tx_ready[e]),
        .up_rx_data_o  (up_rx_data[e]),
        .up_rx_keep_o  (up_rx_keep[e]),
        .up_rx_last_o  (up_rx_last[e]),
        .up_rx_valid_o (up_rx_valid[e]),
        .up_rx_ready_i (up_rx_ready[e]),
        .up_run_o      (),
        .up_run_i      (1'b1),
        .phy_tx_data_o (phy_tx_data[e]),
        .phy_tx_ctrl_o (phy_tx_ctrl[e]),
        .phy_tx_valid_o(phy_tx_valid[e]),
        .phy_tx_ready_i(phy_tx_ready[e]),
        .phy_rx_data_i (phy_rx_data[e]),
        .phy_rx_ctrl_i (phy_rx_ctrl[e]),
        .phy_rx_err_i  (phy_rx_err[e]),
        .phy_rx_valid_i(phy_rx_valid[e])
    );

    tb_link_channel #(
        .Latency(Latency),
        .Stream (e + 1)
    ) u_channel (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_data_i  (phy_tx_data[e]),
        .in_ctrl_i  (phy_tx_ctrl[e]),
        .in_valid_i (phy_tx_valid[e]),
        .in_ready_o (phy_tx_ready[e]),
        .out_data_o (phy_rx_data[1-e]),
        .out_ctrl_o (phy_rx_ctrl[1-e]),
        .out_err_o  (phy_rx_err[1-e]),
        .out_valid_o(phy_rx_valid[1-e])
    );
  end

  // TEST SETTINGS
  string test_name = "pair_random";
  int unsigned seed = 1;
  longint unsigned timeout_cycles = 2_000_000;
  int unsigned max_payload = 256;
  int unsigned peer_max_payload = 0;  // end 1, when it differs from end 0
  int unsigned afc_frames = 4;
  int unsigned replay_timer = 1024;
  int unsigned nac_timer = 512;
  int unsigned replay_limit = 4;
  tb_link_rng rng;
  tb_link_rng source_rng[2];  // one stream per process, so runs repeat whatever the process order
  tb_link_rng sink_rng[2];
  tb_link_model model[2];
  bit env_ready = 1'b0;  // models built, so the monitors may run

  // Upper stream behaviour
  int unsigned source_gap_percent[2];
  int unsigned sink_stall_percent[2];
  int unsigned sink_long_stall_one_in[2];  // per cycle, 0 for none
  int unsigned sink_long_stall_cycles[2];
  bit keep_zero_allowed = 1'b1;
  bit link_must_stay_up = 1'b1;
  bit replay_latency_checked = 1'b1;

  // SOURCES
  bytes_t source_queue[2][$];
  bytes_t taken[2][$];  // packets taken by each end's upper transmit, in order
  bytes_t taking[2];
  longint unsigned last_beat_cycle[2][$];  // single-frame packets only, for the latency target
  int unsigned source_beat[2];
  bytes_t source_packet[2];
  bit source_busy[2];

  // Stream inputs of the design change at the falling edge.
  for (genvar e = 0; e < 2; e++) begin : g_source
    logic [63:0] next_data;
    logic [7:0] next_keep;
    logic next_last;
    logic next_valid;

    logic [63:0] drive_data;
    logic [7:0] drive_keep;
    logic drive_last;
    logic drive_valid;

    assign up_tx_data[e]  = drive_data;
    assign up_tx_keep[e]  = drive_keep;
    assign up_tx_last[e]  = drive_last;
    assign up_tx_valid[e] = drive_valid;

    always @(negedge clk or negedge end_reset_n[e]) begin
      if (!end_reset_n[e]) begin
        drive_valid <= 1'b0;
        drive_data  <= '0;
        drive_keep  <= '0;
        drive_last  <= 1'b0;
      end else begin
        drive_valid <= next_valid;
        drive_data  <= next_data;
        drive_keep  <= next_keep;
        drive_last  <= next_last;
      end
    end

    // A reset of the end also resets its upper side, and a packet partly
    // taken is kept as sent, because its frames may already be on the way.
    always @(posedge clk or negedge end_reset_n[e]) begin
      if (!end_reset_n[e]) begin
        next_valid = 1'b0;
        next_data = '0;
        next_keep = '0;
        next_last = 1'b0;
        source_busy[e] = 1'b0;
        if (taking[e].size() > 0) begin
          taken[e].push_back(taking[e]);
          last_beat_cycle[e].push_back('1);
          taking[e] = {};
        end
      end else if (env_ready) begin
        if (up_tx_valid[e] && up_tx_ready[e]) begin
          automatic int unsigned bytes = up_tx_last[e] ? keep_bytes(up_tx_keep[e]) : 8;
          for (int b = 0; b < bytes; b++) taking[e].push_back(up_tx_data[e][8*b+:8]);
          model[e].up_tx_beat(up_tx_data[e], up_tx_keep[e], up_tx_last[e]);
          source_beat[e]++;
          if (up_tx_last[e]) begin
            if (taking[e].size() <= max_payload) last_beat_cycle[e].push_back(cycle);
            else last_beat_cycle[e].push_back('1);
            taken[e].push_back(taking[e]);
            taking[e] = {};
            source_busy[e] = 1'b0;
          end
        end

        if (!source_busy[e] && source_queue[e].size() > 0) begin
          source_packet[e] = source_queue[e].pop_front();
          source_beat[e]   = 0;
          source_busy[e]   = 1'b1;
        end

        if (!(up_tx_valid[e] && !up_tx_ready[e])) begin
          if (source_busy[e] && !source_rng[e].chance(source_gap_percent[e])) begin
            automatic int unsigned size = source_packet[e].size();
            automatic int unsigned first = source_beat[e] * 8;
            automatic bit last = first + 8 >= size;
            automatic logic [63:0] data = '0;
            for (int b = 0; b < 8 && first + b < size; b++)
            data[8*b+:8] = source_packet[e][first+b];
            for (int b = size - first; last && b < 8; b++)
            data[8*b+:8] = source_rng[e].byte_value();
            next_data = data;
            next_last = last;
            if (!last) next_keep = 8'(source_rng[e].next());
            else if (size % 8 == 0 && keep_zero_allowed && source_rng[e].chance(10))
              next_keep = 8'h00;
            else next_keep = keep_of(size - first);
            next_valid = 1'b1;
          end else begin
            next_valid = 1'b0;
          end
        end
      end
    end
  end

  // SINKS AND SCOREBOARD
  bytes_t delivering[2];
  longint unsigned delivered[2];  // packets delivered to each end's upper side
  longint unsigned cut_packets[2];
  bit relaxed[2];  // a link down was seen, so packets in flight may be lost
  int unsigned stall_left[2];
  int unsigned long_stalls[2];
  bit rx_in_packet[2];
  longint unsigned first_end_cycle[2][$];  // end word of each first frame, at the PHY receive port

  function automatic bit same_start(bytes_t packet, bytes_t sent, bit cut);
    if (cut ? packet.size() >= sent.size() : packet.size() != sent.size()) return 1'b0;
    for (int i = 0; i < packet.size(); i++) if (packet[i] != sent[i]) return 1'b0;
    return 1'b1;
  endfunction

  // A cut packet may be one that the sender is still taking, because a packet
  // partly taken at link down is taken to its last beat and discarded.
  function automatic void check_delivered(int unsigned e, bytes_t packet, bit cut);
    int unsigned from = 1 - e;
    int unsigned index = delivered[e];
    bit found = 1'b0;
    while (!found && index < taken[from].size()) begin
      found = same_start(packet, taken[from][index], cut);
      if (!found && !relaxed[e]) begin
        tb_link_log::error($sformatf(
                           "end %0d: packet %0d of %0d bytes differs from the one sent (%0d bytes)",
                           e,
                           index,
                           packet.size(),
                           taken[from][index].size()
                           ));
        delivered[e]++;
        return;
      end
      index++;
    end
    if (!found && cut && same_start(packet, taking[from], 1'b1)) begin
      found = 1'b1;
      index = taken[from].size() + 1;
    end
    tb_link_log::check(
        found, $sformatf(
        "end %0d: delivered packet of %0d bytes matches nothing sent", e, packet.size()));
    tb_link_log::check(!cut || relaxed[e], $sformatf(
                       "end %0d: packet cut short while the link stayed up", e));
    if (found) delivered[e] = index;
    if (cut) cut_packets[e]++;
  endfunction

  for (genvar e = 0; e < 2; e++) begin : g_sink
    logic next_ready;

    logic drive_ready;

    assign up_rx_ready[e] = drive_ready;

    always @(negedge clk or negedge end_reset_n[e]) begin
      if (!end_reset_n[e]) drive_ready <= 1'b0;
      else drive_ready <= next_ready;
    end

    always @(posedge clk or negedge end_reset_n[e]) begin
      if (!end_reset_n[e]) begin
        next_ready = 1'b0;
        stall_left[e] = 0;
        rx_in_packet[e] = 1'b0;
        delivering[e] = {};
        first_end_cycle[e] = {};
      end else if (env_ready) begin
        if (up_rx_valid[e] && !rx_in_packet[e]) begin
          if (first_end_cycle[e].size() > 0) begin
            rx_latency_sample(e, cycle - first_end_cycle[e].pop_front());
          end
          rx_in_packet[e] = 1'b1;
        end
        if (up_rx_valid[e] && up_rx_ready[e]) begin
          automatic bit cut = up_rx_last[e] && up_rx_keep[e] == 8'h00 && up_rx_data[e] == '0;
          if (!cut) begin
            automatic int unsigned bytes = up_rx_last[e] ? keep_bytes(up_rx_keep[e]) : 8;
            model[e].up_rx_beat(up_rx_data[e], up_rx_keep[e], up_rx_last[e]);
            for (int b = 0; b < bytes; b++) delivering[e].push_back(up_rx_data[e][8*b+:8]);
          end
          if (up_rx_last[e]) begin
            check_delivered(e, delivering[e], cut);
            delivering[e]   = {};
            rx_in_packet[e] = 1'b0;
          end
        end

        if (stall_left[e] > 0) stall_left[e]--;
        else if (sink_rng[e].one_in(sink_long_stall_one_in[e])) begin
          stall_left[e] =
              sink_rng[e].range(sink_long_stall_cycles[e] / 4, sink_long_stall_cycles[e]);
          long_stalls[e]++;
        end
        next_ready = stall_left[e] == 0 && !sink_rng[e].chance(sink_stall_percent[e]);
      end
    end
  end

  // PHY MONITORS
  bit tx_held[2];  // a word was offered and not taken in the previous cycle
  bit tx_new_frame[2];
  longint unsigned new_payload_words[2];
  longint unsigned tx_latency_max[2];
  longint unsigned tx_latency_count[2];
  longint unsigned rx_latency_max[2];
  longint unsigned rx_latency_count[2];
  bit measure_latency;

  function automatic void rx_latency_sample(int unsigned e, longint unsigned latency);
    if (!measure_latency) return;
    if (latency > rx_latency_max[e]) rx_latency_max[e] = latency;
    rx_latency_count[e]++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int e = 0; e < 2; e++) tx_held[e] = 1'b0;
    end else if (env_ready) begin
      cycle <= cycle + 1;
      for (int e = 0; e < 2; e++) begin
        model[e].cycle = cycle;

        // Receive port
        if (phy_rx_valid[e]) begin
          automatic longint unsigned committed = model[e].frames_committed_total;
          automatic bit first = model[e].frame_start[39];
          automatic bit was_in_packet = model[e].rx_in_packet;
          model[e].rx_word(phy_rx_ctrl[e], phy_rx_err[e], phy_rx_data[e]);
          if (model[e].frames_committed_total != committed && first && !was_in_packet)
            first_end_cycle[e].push_back(cycle);
        end

        // Transmit port
        if (phy_tx_valid[e] && !tx_held[e]) begin
          automatic tb_word_kind_e kind = word_kind(phy_tx_ctrl[e], phy_tx_data[e]);
          if (kind == KindStart && !model[e].tx_in_frame && phy_tx_data[e][55:48] == model[e].next_new
              && phy_tx_data[e][39] && last_beat_cycle[e].size() > 0) begin
            automatic longint unsigned taken_at = last_beat_cycle[e].pop_front();
            if (taken_at != '1 && measure_latency) begin
              if (cycle - taken_at > tx_latency_max[e]) tx_latency_max[e] = cycle - taken_at;
              tx_latency_count[e]++;
            end
          end
          model[e].tx_offer(phy_tx_ctrl[e], phy_tx_data[e]);
        end
        if (phy_tx_valid[e] && phy_tx_ready[e]) begin
          automatic tb_word_kind_e kind = word_kind(phy_tx_ctrl[e], phy_tx_data[e]);
          if (kind == KindStart && !model[e].tx_in_frame)
            tx_new_frame[e] = phy_tx_data[e][55:48] == model[e].next_new;
          if (kind == KindPayload && tx_new_frame[e]) new_payload_words[e]++;
          model[e].tx_word(phy_tx_ctrl[e], phy_tx_data[e]);
        end
        tx_held[e] = phy_tx_valid[e] && !phy_tx_ready[e];
      end
    end
  end

  // Interrupts must stay low when only DOWN and PROTOCOL are enabled
  always @(posedge clk) begin
    if (rst_n && link_must_stay_up) begin
      for (int e = 0; e < 2; e++) begin
        if (irq[e]) begin
          tb_link_log::error(
              $sformatf("end %0d: interrupt raised, the link went down or saw a protocol error", e
              ));
          link_must_stay_up = 1'b0;
        end
      end
    end
  end

  // REGISTER ACCESS
  // Requests change at the falling edge and are sampled at the rising edge.
  semaphore write_lock[2];
  semaphore read_lock [2];

  task automatic reg_write(int unsigned e, logic [11:0] address, logic [31:0] value,
                           logic [3:0] strobe = 4'hF);
    int unsigned waited = 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    write_lock[e].get(1);
    @(negedge clk);
    axil_req[e].aw.addr  = address;
    axil_req[e].aw.prot  = 3'b000;
    axil_req[e].w.data   = value;
    axil_req[e].w.strb   = strobe;
    axil_req[e].aw_valid = 1'b1;
    axil_req[e].w_valid  = 1'b1;
    axil_req[e].b_ready  = 1'b1;
    forever begin
      @(posedge clk);
      if (axil_rsp[e].aw_ready) aw_done = 1'b1;
      if (axil_rsp[e].w_ready) w_done = 1'b1;
      if (axil_rsp[e].b_valid) begin
        tb_link_log::check(aw_done && w_done, $sformatf(
                           "end %0d: write response before address and data", e));
        tb_link_log::check(
            axil_rsp[e].b_resp == 2'b00, $sformatf(
            "end %0d: write to 0x%03x got response %0d", e, address, axil_rsp[e].b_resp));
        break;
      end
      @(negedge clk);
      axil_req[e].aw_valid = !aw_done;
      axil_req[e].w_valid  = !w_done;
      if (++waited > 1000) begin
        tb_link_log::error($sformatf("end %0d: write to 0x%03x not answered", e, address));
        break;
      end
    end
    @(negedge clk);
    axil_req[e].aw_valid = 1'b0;
    axil_req[e].w_valid  = 1'b0;
    axil_req[e].b_ready  = 1'b0;
    write_lock[e].put(1);
  endtask

  task automatic reg_read(int unsigned e, logic [11:0] address, output logic [31:0] value);
    int unsigned waited = 0;
    bit ar_done = 1'b0;
    value = '0;
    read_lock[e].get(1);
    @(negedge clk);
    axil_req[e].ar.addr  = address;
    axil_req[e].ar.prot  = 3'b000;
    axil_req[e].ar_valid = 1'b1;
    axil_req[e].r_ready  = 1'b1;
    forever begin
      @(posedge clk);
      if (axil_rsp[e].ar_ready) ar_done = 1'b1;
      if (axil_rsp[e].r_valid) begin
        tb_link_log::check(ar_done, $sformatf("end %0d: read data before the address was taken", e
                           ));
        tb_link_log::check(
            axil_rsp[e].r_resp == 2'b00, $sformatf(
            "end %0d: read of 0x%03x got response %0d", e, address, axil_rsp[e].r_resp));
        value = axil_rsp[e].r_data;
        break;
      end
      @(negedge clk);
      axil_req[e].ar_valid = !ar_done;
      if (++waited > 1000) begin
        tb_link_log::error($sformatf("end %0d: read of 0x%03x not answered", e, address));
        break;
      end
    end
    @(negedge clk);
    axil_req[e].ar_valid = 1'b0;
    axil_req[e].r_ready  = 1'b0;
    read_lock[e].put(1);
  endtask

  task automatic expect_reg(int unsigned e, logic [11:0] address, logic [31:0] expected,
                            string what);
    logic [31:0] value;
    reg_read(e, address, value);
    tb_link_log::check(
        value == expected, $sformatf(
        "end %0d: %s (0x%03x) reads 0x%08x, expected 0x%08x", e, what, address, value, expected));
  endtask

  // BRING-UP
  task automatic configure(int unsigned e);
    int unsigned payload = e == 1 && peer_max_payload != 0 ? peer_max_payload : max_payload;
    reg_write(e, RegMaxPayload, payload);
    reg_write(e, RegAfcFrames, afc_frames);
    reg_write(e, RegNacTimer, nac_timer);
    reg_write(e, RegReplayTimer, replay_timer);
    reg_write(e, RegReplayLimit, replay_limit);
    reg_write(e, RegIntEnable, (1 << CauseDown) | (1 << CauseProtocol));
    model[e].max_payload = payload;
  endtask

  task automatic bring_up();
    logic [31:0] status[2];
    int unsigned polls = 0;
    fork
      configure(0);
      configure(1);
    join
    fork
      begin
        reg_write(0, RegCtrl, 32'h1);
        model[0].start_init();
      end
      begin
        reg_write(1, RegCtrl, 32'h1);
        model[1].start_init();
      end
    join
    do begin
      repeat (50) @(posedge clk);
      reg_read(0, RegStatus, status[0]);
      reg_read(1, RegStatus, status[1]);
      polls++;
    end while ((status[0][1:0] != 2'd2 || status[1][1:0] != 2'd2) && polls < 200);
    tb_link_log::check(
        status[0][1:0] == 2'd2 && status[1][1:0] == 2'd2, $sformatf(
        "link not up after %0d cycles (STATUS 0x%08x and 0x%08x)", polls * 50, status[0], status[1]
        ));
    tb_link_log::info($sformatf("link up at cycle %0d", cycle));
  endtask

  // TRAFFIC
  function automatic bytes_t random_packet(int unsigned size);
    bytes_t packet;
    for (int i = 0; i < size; i++) packet.push_back(rng.byte_value());
    return packet;
  endfunction

  function automatic int unsigned random_size();
    int unsigned pick = rng.range(0, 99);
    if (pick < 45) return rng.range(1, 64);
    if (pick < 80) return rng.range(65, 2048);
    if (pick < 95) return rng.range(2049, 8192);
    return rng.range(8193, 32768);
  endfunction

  function automatic void queue_random(int unsigned e, int unsigned count);
    repeat (count) source_queue[e].push_back(random_packet(random_size()));
  endfunction

  function automatic void queue_fixed(int unsigned e, int unsigned count, int unsigned size);
    repeat (count) source_queue[e].push_back(random_packet(size));
  endfunction

  function automatic bit all_delivered();
    for (int e = 0; e < 2; e++) begin
      if (source_queue[e].size() > 0 || source_busy[e]) return 1'b0;
      if (delivered[1-e] < taken[e].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_delivered(longint unsigned limit);
    longint unsigned start = cycle;
    while (!all_delivered() && cycle - start < limit) @(posedge clk);
    tb_link_log::check(all_delivered(), $sformatf(
                       "traffic not delivered after %0d cycles (end 0: %0d of %0d, end 1: %0d of %0d)",
                       limit,
                       delivered[1],
                       taken[0].size(),
                       delivered[0],
                       taken[1].size()
                       ));
  endtask

  task automatic set_faults(int unsigned e, int unsigned drop, int unsigned corrupt,
                            int unsigned flip, int unsigned symbol, int unsigned frame_one_in);
    if (e == 0) begin
      g_end[0].u_channel.drop_ppm = drop;
      g_end[0].u_channel.corrupt_ppm = corrupt;
      g_end[0].u_channel.ctrl_flip_ppm = flip;
      g_end[0].u_channel.symbol_ppm = symbol;
      g_end[0].u_channel.frame_one_in = frame_one_in;
    end else begin
      g_end[1].u_channel.drop_ppm = drop;
      g_end[1].u_channel.corrupt_ppm = corrupt;
      g_end[1].u_channel.ctrl_flip_ppm = flip;
      g_end[1].u_channel.symbol_ppm = symbol;
      g_end[1].u_channel.frame_one_in = frame_one_in;
    end
  endtask

  task automatic set_ready_low(int unsigned percent);
    g_end[0].u_channel.ready_low_percent = percent;
    g_end[1].u_channel.ready_low_percent = percent;
    replay_latency_checked = percent == 0;
  endtask

  // CHECKS AT REST
  task automatic check_at_rest();
    logic [31:0] value[NumCounters];
    longint unsigned counts_before[NumCounters];
    logic [31:0] cause;
    repeat (1500) @(posedge clk);
    for (int e = 0; e < 2; e++) begin
      tb_link_log::check(model[e].idle(), $sformatf("end %0d: model not idle at rest", e));
      expect_reg(e, RegStatus, 32'h0000_0002, "STATUS");
      expect_reg(e, RegCredit, model[e].credit_at_rest(), "CREDIT");
      expect_reg(e, RegSeq, model[e].seq_at_rest(), "SEQ");
      tb_link_log::check(model[e].peer_buf_words == BufWords, $sformatf(
                         "end %0d: INIT received with %0d words", e, model[e].peer_buf_words));
      expect_reg(e, RegPeer, model[e].peer_buf_words, "PEER");
      // Refresh AFCs, and a NAC that names a frame not yet sent, go on at
      // rest, so each counter is held to the model counts from before and
      // after the reads.
      counts_before = model[e].counters;
      repeat (4) @(posedge clk);
      for (int i = 0; i < NumCounters; i++) reg_read(e, RegCounters + 12'(4 * i), value[i]);
      check_counters(e, value, counts_before);
      reg_read(e, RegIntCause, cause);
      check_causes(e, cause, value);
      reg_write(e, RegIntCause, 32'hFF);
      expect_reg(e, RegIntCause, 32'h0, "INT_CAUSE after clearing");
    end
  endtask

  function automatic void check_counters(int unsigned e, logic [31:0] value[NumCounters],
                                         longint unsigned counts_before[NumCounters]);
    tb_link_model m = model[e];
    int unsigned ambiguous = m.start_symbol_frames;
    bit split_ok = 1'b0;
    longint unsigned replay_bound = m.nacs_accepted + cycle / replay_timer + 1;
    string names[NumCounters] = '{
        "FRAMES_SENT",
        "FRAMES_REPLAYED",
        "REPLAYS",
        "FRAMES_RECEIVED",
        "CRC_ERRORS",
        "FRAME_ERRORS",
        "SEQ_ERRORS",
        "DUPLICATES",
        "CTRL_ERRORS",
        "NACS_SENT",
        "NACS_RECEIVED",
        "AFCS_SENT",
        "AFCS_RECEIVED",
        "PROTOCOL_ERRORS",
        "TX_DISCARDS",
        "RX_DISCARDS"
    };
    for (int i = 0; i < NumCounters; i++) begin
      if (i == ModelReplays || i == ModelCrcErrors || i == ModelFrameErrors || i == ModelCtrlErrors)
        continue;
      tb_link_log::check(value[i] >= 32'(counts_before[i]) && value[i] <= 32'(m.counters[i]),
                         $sformatf(
                         "end %0d: %s is %0d, expected %0d to %0d",
                         e,
                         names[i],
                         value[i],
                         counts_before[i],
                         m.counters[i]
                         ));
    end
    for (int x = 0; x <= ambiguous; x++) begin
      if (value[ModelCrcErrors] == 32'(m.counters[ModelCrcErrors] + x)
          && value[ModelCtrlErrors] == 32'(m.counters[ModelCtrlErrors] + ambiguous - x)
          && value[ModelFrameErrors] == 32'(m.counters[ModelFrameErrors] + ambiguous - x))
      begin
        split_ok = 1'b1;
        if (ambiguous > 0)
          tb_link_log::info($sformatf(
                            "end %0d: %0d of %0d frames with a symbol error on the start word counted as CRC errors",
                            e,
                            x,
                            ambiguous
                            ));
      end
    end
    tb_link_log::check(split_ok, $sformatf(
                       "end %0d: CRC_ERRORS %0d, FRAME_ERRORS %0d, CTRL_ERRORS %0d, expected %0d, %0d, %0d (%0d open)",
                       e,
                       value[ModelCrcErrors],
                       value[ModelFrameErrors],
                       value[ModelCtrlErrors],
                       m.counters[ModelCrcErrors],
                       m.counters[ModelFrameErrors],
                       m.counters[ModelCtrlErrors],
                       ambiguous
                       ));
    tb_link_log::check(
        value[ModelReplays] >= 32'(m.counters[ModelFramesReplayed] > 0)
                       && value[ModelReplays] <= 32'(replay_bound),
        $sformatf(
        "end %0d: REPLAYS %0d with %0d frames replayed and at most %0d due",
        e,
        value[ModelReplays],
        m.counters[ModelFramesReplayed],
        replay_bound
        ));
    tb_link_log::info($sformatf(
                      "end %0d: sent %0d, replayed %0d in %0d replays, received %0d, CRC %0d, frame %0d, seq %0d, dup %0d, ctrl %0d, NAC %0d/%0d, AFC %0d/%0d",
                      e,
                      value[0],
                      value[1],
                      value[2],
                      value[3],
                      value[4],
                      value[5],
                      value[6],
                      value[7],
                      value[8],
                      value[9],
                      value[10],
                      value[11],
                      value[12]
                      ));
  endfunction

  function automatic void check_causes(int unsigned e, logic [31:0] cause,
                                       logic [31:0] value[NumCounters]);
    logic [7:0] expected = '0;
    expected[CauseInit] = 1'b1;
    expected[CauseUp] = 1'b1;
    expected[CauseRxError] = value[ModelCrcErrors] + value[ModelFrameErrors] + value[ModelSeqErrors] != 0;
    expected[CauseCtrlError] = value[ModelCtrlErrors] != 0;
    expected[CauseReplay] = value[ModelReplays] != 0;
    expected[CauseDiscard] = value[ModelTxDiscards] + value[ModelRxDiscards] != 0;
    tb_link_log::check(cause == 32'(expected), $sformatf(
                       "end %0d: INT_CAUSE 0x%02x, expected 0x%02x", e, cause, expected));
  endfunction

  // TESTS
  task automatic run_traffic(int unsigned packets, longint unsigned limit);
    queue_random(0, packets);
    queue_random(1, packets);
    wait_delivered(limit);
  endtask

  task automatic test_random();
    int unsigned packets = 40;
    void'($value$plusargs("PACKETS=%d", packets));
    bring_up();
    run_traffic(packets, 1_500_000);
    check_at_rest();
  endtask

  task automatic test_faults();
    int unsigned packets = 40;
    int unsigned rate = 300;
    void'($value$plusargs("PACKETS=%d", packets));
    void'($value$plusargs("FAULT_PPM=%d", rate));
    bring_up();
    for (int e = 0; e < 2; e++) set_faults(e, rate, rate, rate / 2, rate / 2, 0);
    run_traffic(packets, 1_500_000);
    for (int e = 0; e < 2; e++) set_faults(e, 0, 0, 0, 0, 0);
    tb_link_log::check(
        model[0].counters[ModelFramesReplayed] + model[1].counters[ModelFramesReplayed] > 0,
        "no frame was replayed, so the faults did not reach the replay path");
    check_at_rest();
  endtask

  task automatic test_sizes();
    bring_up();
    for (int i = 0; i < 6; i++) begin
      for (int e = 0; e < 2; e++) begin
        queue_fixed(e, 3, 1);
        queue_fixed(e, 1, 32768);
        queue_fixed(e, 2, 1);
      end
    end
    wait_delivered(1_500_000);
    check_at_rest();
  endtask

  task automatic test_stalls();
    int unsigned rate = 0;
    void'($value$plusargs("FAULT_PPM=%d", rate));
    bring_up();
    for (int e = 0; e < 2; e++) begin
      source_gap_percent[e] = 30;
      sink_stall_percent[e] = 20;
      sink_long_stall_one_in[e] = 3000;
      sink_long_stall_cycles[e] = 6000;
      set_faults(e, rate, rate, rate / 2, rate / 2, 0);
    end
    run_traffic(30, 2_000_000);
    for (int e = 0; e < 2; e++) set_faults(e, 0, 0, 0, 0, 0);
    tb_link_log::check(long_stalls[0] + long_stalls[1] > 0,
                       "no long stall of the upper receive side happened");
    tb_link_log::info($sformatf("%0d and %0d long upper-side stalls", long_stalls[0], long_stalls[1]
                      ));
    check_at_rest();
  endtask

  // Measured between two shares of the new payload words, to leave out the start and the drain
  task automatic measure_throughput(longint unsigned total_words[2], int unsigned from_percent,
                                    int unsigned to_percent, output real ratio[2]);
    longint unsigned base[2];
    longint unsigned started[2];
    longint unsigned ended[2];
    for (int e = 0; e < 2; e++) begin
      base[e] = new_payload_words[e];
      started[e] = 0;
      ended[e] = 0;
    end
    while (ended[0] == 0 || ended[1] == 0) begin
      @(posedge clk);
      for (int e = 0; e < 2; e++) begin
        longint unsigned done = new_payload_words[e] - base[e];
        if (started[e] == 0 && done >= total_words[e] * from_percent / 100) started[e] = cycle;
        if (ended[e] == 0 && done >= total_words[e] * to_percent / 100) ended[e] = cycle;
      end
      if (cycle > timeout_cycles) break;
    end
    for (int e = 0; e < 2; e++) begin
      ratio[e] = ended[e] > started[e] ?
          real'(total_words[e] * (to_percent - from_percent) / 100) / real'(ended[e] - started[e]) : 0.0;
    end
  endtask

  task automatic throughput_phase(int unsigned packets, int unsigned from_percent,
                                  int unsigned to_percent, output real ratio[2]);
    longint unsigned words[2];
    for (int e = 0; e < 2; e++) begin
      queue_fixed(e, packets, 8192);
      words[e] = longint'(packets) * 1024;
    end
    measure_throughput(words, from_percent, to_percent, ratio);
    wait_delivered(1_000_000);
  endtask

  function automatic void steady_streams();
    for (int e = 0; e < 2; e++) begin
      source_gap_percent[e] = 0;
      sink_stall_percent[e] = 0;
    end
  endfunction

  task automatic test_throughput();
    real ratio[2];
    int unsigned packets = 24;
    void'($value$plusargs("PACKETS=%d", packets));
    max_payload = 256;
    afc_frames  = 4;
    steady_streams();
    bring_up();
    throughput_phase(packets, 25, 75, ratio);
    for (int e = 0; e < 2; e++) begin
      tb_link_log::info(
          $sformatf(
          "end %0d: payload words on %0.2f%% of transmit cycles (target 90%%)", e, 100.0 * ratio[e]
          ));
      tb_link_log::check(ratio[e] >= 0.90, $sformatf(
                         "end %0d: throughput %0.2f%% below 90%%", e, 100.0 * ratio[e]));
    end
    check_at_rest();
  endtask

  task automatic test_errors();
    real clean[2];
    real lossy[2];
    int unsigned packets = 48;
    longint unsigned corrupted;
    void'($value$plusargs("PACKETS=%d", packets));
    steady_streams();
    bring_up();
    throughput_phase(packets, 5, 95, clean);
    for (int e = 0; e < 2; e++) set_faults(e, 0, 0, 0, 0, 1000);
    throughput_phase(packets, 5, 95, lossy);
    for (int e = 0; e < 2; e++) set_faults(e, 0, 0, 0, 0, 0);
    corrupted = g_end[0].u_channel.frames_corrupted + g_end[1].u_channel.frames_corrupted;
    tb_link_log::check(corrupted > 0,
                       "no frame was corrupted, so the error target was not exercised");
    for (int e = 0; e < 2; e++) begin
      tb_link_log::info($sformatf(
                        "end %0d: throughput %0.2f%% with one frame in 1000 corrupted, %0.2f%% without (ratio %0.3f, target 0.8)",
                        e,
                        100.0 * lossy[e],
                        100.0 * clean[e],
                        lossy[e] / clean[e]
                        ));
      tb_link_log::check(
          lossy[e] >= 0.8 * clean[e], $sformatf(
          "end %0d: throughput with errors below 80%% of %0.2f%%", e, 100.0 * clean[e]));
    end
    tb_link_log::info($sformatf(
                      "%0d frames corrupted (%0d and %0d frames seen)",
                      corrupted,
                      g_end[0].u_channel.frames_seen,
                      g_end[1].u_channel.frames_seen
                      ));
    check_at_rest();
  endtask

  task automatic test_latency();
    steady_streams();
    bring_up();
    measure_latency = 1'b1;
    for (int i = 0; i < 12; i++) begin
      int unsigned e = i % 2;
      repeat (600) @(posedge clk);
      queue_fixed(e, 1, 32);
      wait_delivered(5000);
    end
    for (int e = 0; e < 2; e++) begin
      tb_link_log::info($sformatf(
                        "end %0d: transmit latency %0d cycles over %0d packets (target 8)",
                        e,
                        tx_latency_max[e],
                        tx_latency_count[e]
                        ));
      tb_link_log::info($sformatf(
                        "end %0d: receive latency %0d cycles over %0d packets (target 8)",
                        e,
                        rx_latency_max[e],
                        rx_latency_count[e]
                        ));
      tb_link_log::check(tx_latency_count[e] == 6 && rx_latency_count[e] == 6, $sformatf(
                         "end %0d: latency measured on %0d and %0d packets, expected 6",
                         e,
                         tx_latency_count[e],
                         rx_latency_count[e]
                         ));
      tb_link_log::check(tx_latency_max[e] <= 8, $sformatf(
                         "end %0d: transmit latency %0d above 8", e, tx_latency_max[e]));
      tb_link_log::check(rx_latency_max[e] <= 8, $sformatf(
                         "end %0d: receive latency %0d above 8", e, rx_latency_max[e]));
    end
    measure_latency = 1'b0;
    check_at_rest();
  endtask

  // A payload word of a 256-byte frame from end 0 is corrupted while end 0 keeps
  // sending 256-byte frames, so the NAC meets a frame in progress.
  task automatic test_replay_start();
    int unsigned injections = 16;
    logic [31:0] replays;
    steady_streams();
    bring_up();
    queue_fixed(0, 40, 8192);
    queue_fixed(1, 8, 8192);
    repeat (2000) @(posedge clk);
    for (int i = 0; i < injections; i++) begin
      g_end[0].u_channel.fault_next(KindPayload, FaultCorrupt);
      repeat (rng.range(1200, 1800)) @(posedge clk);
    end
    wait_delivered(1_000_000);
    reg_read(0, RegCounters + 12'(4 * ModelReplays), replays);
    tb_link_log::check(model[1].counters[ModelNacsSent] == injections && replays == injections,
                       $sformatf(
                       "%0d NACs sent and %0d replays for %0d corrupted words",
                       model[1].counters[ModelNacsSent],
                       replays,
                       injections
                       ));
    tb_link_log::check(model[0].nacs_in_long_frames > 0,
                       "no NAC arrived while a 256-byte frame was being sent");
    tb_link_log::info($sformatf(
                      "%0d of the NACs arrived while a 256-byte frame was being sent",
                      model[0].nacs_in_long_frames
                      ));
    tb_link_log::info($sformatf(
                      "end 0: replay start %0d cycles after the NAC at most, over %0d replays (target 48)",
                      model[0].replay_latency_max,
                      model[0].replay_latency_count
                      ));
    tb_link_log::check(model[0].replay_latency_count >= injections / 2, $sformatf(
                       "only %0d replays measured for %0d corrupted words",
                       model[0].replay_latency_count,
                       injections
                       ));
    check_at_rest();
  endtask

  // End 0 is disabled and enabled again in mid-traffic, and end 1 sees its peer
  // restart. Packets in flight may be lost, so the models stop following the
  // words and the scoreboard alone checks order, duplicates and cut packets.
  task automatic test_restart();
    logic [31:0] status;
    int unsigned polls = 0;
    int unsigned rate = 0;
    void'($value$plusargs("FAULT_PPM=%d", rate));
    link_must_stay_up = 1'b0;
    for (int e = 0; e < 2; e++) begin
      sink_stall_percent[e] = 5;
      source_gap_percent[e] = 5;
    end
    bring_up();
    reg_write(0, RegCtrl, 32'h3);
    reg_write(1, RegCtrl, 32'h3);
    for (int e = 0; e < 2; e++) set_faults(e, rate, rate, rate / 2, rate / 2, 0);
    queue_random(0, 30);
    queue_random(1, 30);
    repeat (rng.range(6000, 12000)) @(posedge clk);

    for (int e = 0; e < 2; e++) begin
      model[e].enabled = 1'b0;
      relaxed[e] = 1'b1;
    end
    reg_write(0, RegCtrl, 32'h0);
    repeat (rng.range(1, 200)) @(posedge clk);
    reg_write(0, RegCtrl, 32'h3);
    do begin
      repeat (50) @(posedge clk);
      reg_read(1, RegStatus, status);
      polls++;
    end while (status[6:4] != 3'd2 && polls < 100);
    tb_link_log::check(status[6:4] == 3'd2, $sformatf(
                       "end 1: STATUS 0x%08x, expected the peer restart cause", status));
    wait_up(5000);

    // Traffic taken after the restart must all arrive
    queue_random(0, 10);
    queue_random(1, 10);
    wait_delivered(1_500_000);
    reg_read(0, RegStatus, status);
    tb_link_log::check(status[6:4] == 3'd1 && status[1:0] == 2'd2, $sformatf(
                       "end 0: STATUS 0x%08x, expected Up with the disabled cause", status));
    for (int e = 0; e < 2; e++) begin
      logic [31:0] cause;
      reg_read(e, RegIntCause, cause);
      tb_link_log::check(cause[CauseDown] && cause[CauseUp] && cause[CauseInit], $sformatf(
                         "end %0d: INT_CAUSE 0x%02x without INIT, UP and DOWN", e, cause));
      tb_link_log::info($sformatf(
                        "end %0d: %0d packets cut short, %0d of %0d delivered",
                        e,
                        cut_packets[e],
                        delivered[e],
                        taken[1-e].size()
                        ));
    end
  endtask

  // Reset is released at a falling edge with a read and a write already
  // presented, so that both meet the first rising edge out of reset.
  task automatic first_cycle_access(int unsigned e);
    bit ar_done = 1'b0;
    bit r_done = 1'b0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_done = 1'b0;
    int unsigned waited = 0;
    logic [31:0] value = '0;
    write_lock[e].get(1);
    read_lock[e].get(1);
    @(negedge clk);
    end_rst_n[e] = 1'b1;
    axil_req[e].ar.addr = RegId;
    axil_req[e].ar_valid = 1'b1;
    axil_req[e].r_ready = 1'b1;
    axil_req[e].aw.addr = RegIntEnable;
    axil_req[e].w.data = 32'h0000_00FF;
    axil_req[e].w.strb = 4'hF;
    axil_req[e].aw_valid = 1'b1;
    axil_req[e].w_valid = 1'b1;
    axil_req[e].b_ready = 1'b1;
    while (!(r_done && b_done) && waited < 1000) begin
      @(posedge clk);
      if (axil_req[e].ar_valid && axil_rsp[e].ar_ready) ar_done = 1'b1;
      if (axil_req[e].aw_valid && axil_rsp[e].aw_ready) aw_done = 1'b1;
      if (axil_req[e].w_valid && axil_rsp[e].w_ready) w_done = 1'b1;
      if (axil_rsp[e].r_valid) begin
        r_done = 1'b1;
        value  = axil_rsp[e].r_data;
      end
      if (axil_rsp[e].b_valid) b_done = 1'b1;
      @(negedge clk);
      axil_req[e].ar_valid = !ar_done;
      axil_req[e].r_ready  = !r_done;
      axil_req[e].aw_valid = !aw_done;
      axil_req[e].w_valid  = !w_done;
      axil_req[e].b_ready  = !b_done;
      waited++;
    end
    axil_req[e] = '0;
    write_lock[e].put(1);
    read_lock[e].put(1);
    tb_link_log::check(r_done && b_done, $sformatf(
                       "end %0d: accesses of the first cycle after reset not answered", e));
    tb_link_log::check(value == 32'h4D4F_4C4B, $sformatf(
                       "end %0d: ID read in the first cycle after reset gave 0x%08x", e, value));
    expect_reg(e, RegIntEnable, 32'h0000_00FF, "INT_ENABLE written in the first cycle after reset");
  endtask

  // End 0 alone is reset in mid-traffic, and end 1 sees its peer restart.
  task automatic test_reset_one();
    logic [31:0] status;
    int unsigned polls = 0;
    link_must_stay_up = 1'b0;
    bring_up();
    reg_write(0, RegCtrl, 32'h3);
    reg_write(1, RegCtrl, 32'h3);
    queue_random(0, 30);
    queue_random(1, 30);
    repeat (rng.range(6000, 12000)) @(posedge clk);

    for (int e = 0; e < 2; e++) begin
      model[e].enabled = 1'b0;
      relaxed[e] = 1'b1;
    end
    @(negedge clk);
    end_rst_n[0] = 1'b0;
    repeat (rng.range(1, 20)) @(negedge clk);
    first_cycle_access(0);
    expect_reg(0, RegStatus, 32'h0, "STATUS after reset");
    expect_reg(0, RegCtrl, 32'h0, "CTRL after reset");
    configure(0);
    reg_write(0, RegCtrl, 32'h3);
    do begin
      repeat (50) @(posedge clk);
      reg_read(1, RegStatus, status);
      polls++;
    end while (status[6:4] != 3'd2 && polls < 100);
    tb_link_log::check(status[6:4] == 3'd2, $sformatf(
                       "end 1: STATUS 0x%08x, expected the peer restart cause", status));
    wait_up(5000);

    // Traffic taken after the reset must all arrive
    queue_random(0, 10);
    queue_random(1, 10);
    wait_delivered(1_500_000);
    for (int e = 0; e < 2; e++) begin
      tb_link_log::info($sformatf(
                        "end %0d: %0d packets cut short, %0d of %0d delivered",
                        e,
                        cut_packets[e],
                        delivered[e],
                        taken[1-e].size()
                        ));
    end
  endtask

  task automatic wait_up(int unsigned limit);
    logic [31:0] status[2];
    int unsigned waited = 0;
    do begin
      repeat (50) @(posedge clk);
      waited += 50;
      reg_read(0, RegStatus, status[0]);
      reg_read(1, RegStatus, status[1]);
    end while ((status[0][1:0] != 2'd2 || status[1][1:0] != 2'd2) && waited < limit);
    tb_link_log::check(
        status[0][1:0] == 2'd2 && status[1][1:0] == 2'd2, $sformatf(
        "link not up again after %0d cycles (STATUS 0x%08x and 0x%08x)", limit, status[0], status[1]
        ));
  endtask

  task automatic test_registers();
    logic [31:0] value;
    expect_reg(0, RegId, 32'h4D4F_4C4B, "ID");
    expect_reg(0, RegVersion, 32'h0001_0000, "VERSION");
    expect_reg(0, RegCtrl, 32'h0, "CTRL");
    expect_reg(0, RegMaxPayload, 256, "MAX_PAYLOAD");
    expect_reg(0, RegAfcFrames, 4, "AFC_FRAMES");
    expect_reg(0, RegAfcTimer, 64, "AFC_TIMER");
    expect_reg(0, RegAfcRefresh, 2048, "AFC_REFRESH");
    expect_reg(0, RegNacTimer, 512, "NAC_TIMER");
    expect_reg(0, RegReplayTimer, 1024, "REPLAY_TIMER");
    expect_reg(0, RegInitTimer, 1024, "INIT_TIMER");
    expect_reg(0, RegReplayLimit, 4, "REPLAY_LIMIT");
    expect_reg(0, RegStatus, 0, "STATUS");
    expect_reg(0, RegCredit, 0, "CREDIT");
    expect_reg(0, RegSeq, 0, "SEQ");
    expect_reg(0, RegPeer, 0, "PEER");
    expect_reg(0, RegIntCause, 0, "INT_CAUSE");
    expect_reg(0, RegIntEnable, 0, "INT_ENABLE");
    for (int i = 0; i < NumCounters; i++) expect_reg(0, RegCounters + 12'(4 * i), 0, "counter");
    expect_reg(0, 12'h02C, 0, "unmapped 0x02C");
    expect_reg(0, 12'h0C0, 0, "unmapped 0x0C0");
    reg_write(0, 12'h0C0, 32'hFFFF_FFFF);
    expect_reg(0, 12'h0C0, 0, "unmapped 0x0C0 after a write");

    // Held within range and rounded down
    reg_write(0, RegMaxPayload, 300);
    expect_reg(0, RegMaxPayload, 256, "MAX_PAYLOAD written 300");
    reg_write(0, RegMaxPayload, 5);
    expect_reg(0, RegMaxPayload, 8, "MAX_PAYLOAD written 5");
    reg_write(0, RegMaxPayload, 100);
    expect_reg(0, RegMaxPayload, 96, "MAX_PAYLOAD written 100");
    reg_write(0, RegAfcFrames, 0);
    expect_reg(0, RegAfcFrames, 1, "AFC_FRAMES written 0");
    reg_write(0, RegAfcFrames, 20);
    expect_reg(0, RegAfcFrames, 16, "AFC_FRAMES written 20");
    reg_write(0, RegAfcTimer, 0);
    expect_reg(0, RegAfcTimer, 1, "AFC_TIMER written 0");
    reg_write(0, RegInitTimer, 0);
    expect_reg(0, RegInitTimer, 1, "INIT_TIMER written 0");
    reg_write(0, RegReplayLimit, 0);
    expect_reg(0, RegReplayLimit, 1, "REPLAY_LIMIT written 0");
    reg_write(0, RegReplayLimit, 32'h0000_0017);
    expect_reg(0, RegReplayLimit, 7, "REPLAY_LIMIT written 0x17");
    reg_write(0, RegReplayLimit, 4);
    reg_write(0, RegInitTimer, 1024);

    // Byte strobes
    reg_write(0, RegAfcTimer, 32'h0000_1234);
    reg_write(0, RegAfcTimer, 32'h0000_AB99, 4'b0010);
    expect_reg(0, RegAfcTimer, 32'h0000_AB34, "AFC_TIMER after a strobed write");
    reg_write(0, RegIntEnable, 32'h0000_00A5, 4'b0001);
    expect_reg(0, RegIntEnable, 32'h0000_00A5, "INT_ENABLE");
    reg_write(0, RegIntEnable, 32'h0);

    // Settings are held while enabled
    reg_write(0, RegAfcTimer, 64);
    reg_write(0, RegMaxPayload, 256);
    reg_write(0, RegAfcFrames, 4);
    reg_write(0, RegCtrl, 32'h1);
    model[0].start_init();
    reg_write(0, RegAfcTimer, 99);
    reg_write(0, RegMaxPayload, 64);
    expect_reg(0, RegAfcTimer, 64, "AFC_TIMER written while enabled");
    expect_reg(0, RegMaxPayload, 256, "MAX_PAYLOAD written while enabled");
    expect_reg(0, RegCtrl, 32'h1, "CTRL with RESTART written as 0");
    reg_read(0, RegStatus, value);
    tb_link_log::check(value[1:0] == 2'd1, $sformatf(
                       "end 0: STATUS 0x%08x, expected Init with the peer down", value));
    reg_read(0, RegIntCause, value);
    tb_link_log::check(value[CauseInit], $sformatf("end 0: INT_CAUSE 0x%02x without INIT", value));

    // Disabled again
    reg_write(0, RegCtrl, 32'h0);
    repeat (20) @(posedge clk);
    reg_read(0, RegStatus, value);
    tb_link_log::check(value[1:0] == 2'd0 && value[6:4] == 3'd1, $sformatf(
                       "end 0: STATUS 0x%08x, expected Down with cause disabled", value));
    reg_read(0, RegIntCause, value);
    tb_link_log::check(value[CauseDown], $sformatf("end 0: INT_CAUSE 0x%02x without DOWN", value));
    reg_write(0, RegIntCause, value);
    expect_reg(0, RegIntCause, 0, "INT_CAUSE after clearing");
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    tb_link_log::verbose = $test$plusargs("VERBOSE");
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TIMEOUT=%d", timeout_cycles));
    void'($value$plusargs("MAX_PAYLOAD=%d", max_payload));
    void'($value$plusargs("PEER_MAX_PAYLOAD=%d", peer_max_payload));
    void'($value$plusargs("AFC_FRAMES=%d", afc_frames));
    void'($value$plusargs("NAC_TIMER=%d", nac_timer));
    void'($value$plusargs("REPLAY_TIMER=%d", replay_timer));
    void'($value$plusargs("REPLAY_LIMIT=%d", replay_limit));
    rng = new(seed, 7);
    for (int e = 0; e < 2; e++) begin
      source_rng[e] = new(seed, 10 + e);
      sink_rng[e]   = new(seed, 20 + e);
    end
    measure_latency = 1'b0;
    for (int e = 0; e < 2; e++) begin
      delivered[e] = 0;
      cut_packets[e] = 0;
      relaxed[e] = 1'b0;
      new_payload_words[e] = 0;
      tx_new_frame[e] = 1'b0;
      tx_latency_max[e] = 0;
      tx_latency_count[e] = 0;
      rx_latency_max[e] = 0;
      rx_latency_count[e] = 0;
      source_beat[e] = 0;
      sink_long_stall_one_in[e] = 0;
      sink_long_stall_cycles[e] = 0;
      long_stalls[e] = 0;
      model[e] = new($sformatf("end %0d", e));
      model[e].buf_words = BufWords;
      write_lock[e] = new(1);
      read_lock[e] = new(1);
      axil_req[e] = '0;
      source_gap_percent[e] = 10;
      sink_stall_percent[e] = 10;
    end
    begin
      automatic int unsigned ready_low = 0;
      void'($value$plusargs("READY_LOW=%d", ready_low));
      set_ready_low(ready_low);
    end

    env_ready = 1'b1;

    // Reset is pulled low after time zero so that its edge reaches every flop
    #0.2 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    tb_link_log::info($sformatf("test %s seed %0d", test_name, seed));

    case (test_name)
      "pair_registers": test_registers();
      "pair_random": test_random();
      "pair_faults": test_faults();
      "pair_sizes": test_sizes();
      "pair_stalls": test_stalls();
      "pair_restart": test_restart();
      "pair_reset_one": test_reset_one();
      "perf_throughput": test_throughput();
      "perf_latency": test_latency();
      "perf_errors": test_errors();
      "perf_replay_start": test_replay_start();
      default: tb_link_log::error($sformatf("unknown test %s", test_name));
    endcase

    if (replay_latency_checked) begin
      for (int e = 0; e < 2; e++) begin
        if (model[e].replay_latency_count > 0)
          tb_link_log::check(model[e].replay_latency_max <= 48, $sformatf(
                             "end %0d: replay started %0d cycles after the NAC, above 48",
                             e,
                             model[e].replay_latency_max
                             ));
      end
    end
    for (int e = 0; e < 2; e++) begin
      tb_link_log::info($sformatf(
                        "end %0d: %0d packets taken, %0d delivered to the peer, %0d beats checked",
                        e,
                        taken[e].size(),
                        delivered[1-e],
                        model[1-e].beats_delivered
                        ));
    end
    finish();
  end

  task automatic finish();
    if (tb_link_log::errors == 0 && tb_link_log::checks > 0) begin
      $display("%0d checks, no errors", tb_link_log::checks);
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("%0d checks, %0d errors", tb_link_log::checks, tb_link_log::errors);
      $display("TEST FAILED %s", test_name);
      $error("%0d errors", tb_link_log::errors);
    end
    $finish;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout_cycles) begin
      tb_link_log::error($sformatf("watchdog: test still running after %0d cycles", timeout_cycles
                         ));
      finish();
    end
  end

  // PORT ASSERTIONS
  // Port copies per end for the concurrent assertions
  for (genvar e = 0; e < 2; e++) begin : g_assert
    wire [63:0] rx_data = up_rx_data[e];
    wire [7:0] rx_keep = up_rx_keep[e];
    wire rx_last = up_rx_last[e];
    wire rx_valid = up_rx_valid[e];
    wire rx_ready = up_rx_ready[e];
    wire [63:0] tx_data = phy_tx_data[e];
    wire tx_ctrl = phy_tx_ctrl[e];
    wire tx_valid = phy_tx_valid[e];
    wire tx_ready = phy_tx_ready[e];
    wire up_ready = up_tx_ready[e];
    wire interrupt = irq[e];

    // Held beats are compared with the values of the previous edge by hand,
    // because Verilator gave wrong past values for the port copies above.
    bit rx_stalled;
    bit tx_stalled;
    logic [63:0] rx_data_before;
    logic [7:0] rx_keep_before;
    logic rx_last_before;
    logic [63:0] tx_data_before;
    logic tx_ctrl_before;

    always @(posedge clk or negedge end_reset_n[e]) begin
      if (!end_reset_n[e]) begin
        rx_stalled = 1'b0;
        tx_stalled = 1'b0;
      end else begin
        if (rx_stalled) begin
          a_up_rx_valid_held :
          assert (up_rx_valid[e])
          else
            tb_link_log::error(
                $sformatf("end %0d: upper receive valid dropped before the beat was taken", e));
          a_up_rx_beat_held :
          assert (up_rx_data[e] == rx_data_before && up_rx_keep[e] == rx_keep_before && up_rx_last[e] == rx_last_before)
          else
            tb_link_log::error($sformatf(
                               "end %0d: upper receive beat changed before it was taken (data 0x%016x to 0x%016x, keep 0x%02x to 0x%02x, last %0d to %0d)",
                               e,
                               rx_data_before,
                               up_rx_data[e],
                               rx_keep_before,
                               up_rx_keep[e],
                               rx_last_before,
                               up_rx_last[e]
                               ));
        end
        if (tx_stalled) begin
          a_phy_tx_held :
          assert (phy_tx_valid[e] && phy_tx_data[e] == tx_data_before && phy_tx_ctrl[e] == tx_ctrl_before)
          else
            tb_link_log::error($sformatf("end %0d: PHY transmit word changed before it was taken", e
                               ));
        end
        rx_stalled = up_rx_valid[e] && !up_rx_ready[e];
        tx_stalled = phy_tx_valid[e] && !phy_tx_ready[e];
        rx_data_before = up_rx_data[e];
        rx_keep_before = up_rx_keep[e];
        rx_last_before = up_rx_last[e];
        tx_data_before = phy_tx_data[e];
        tx_ctrl_before = phy_tx_ctrl[e];
      end
    end

    a_up_rx_keep :
    assert property (@(posedge clk) disable iff (!end_reset_n[e]) rx_valid && !rx_last |-> rx_keep == 8'hFF)
    else
      tb_link_log::error($sformatf("end %0d: upper receive keep not full before the last beat", e));

    a_up_rx_last_keep :
    assert property (@(posedge clk) disable iff (!end_reset_n[e]) rx_valid && rx_last |-> rx_keep != 8'h00 || rx_data == '0)
    else
      tb_link_log::error($sformatf("end %0d: last upper receive beat with an empty keep and data", e
                         ));

    a_known :
    assert property (@(posedge clk) disable iff (!end_reset_n[e]) !$isunknown(
        {up_ready, rx_valid, tx_valid, interrupt}
    ))
    else tb_link_log::error($sformatf("end %0d: control output unknown", e));

    a_reset_quiet :
    assert property (@(posedge clk) !end_reset_n[e] |-> !up_ready && !rx_valid && !tx_valid && !interrupt
                     && !axil_rsp[e].aw_ready && !axil_rsp[e].w_ready && !axil_rsp[e].b_valid
                     && !axil_rsp[e].ar_ready && !axil_rsp[e].r_valid)
    else tb_link_log::error($sformatf("end %0d: a port is active in reset", e));
  end

endmodule
