// Unit testbench of the link framer and sender against a scripted peer.
module tb_link_sender;

  import mo_link_pkg::*;

  // The small sizes fill the frame table and the replay buffer more often.
`ifdef LINK_SMALL
  localparam mo_link_cfg_t Cfg = MoLinkSmallCfg;
`else
  localparam mo_link_cfg_t Cfg = MoLinkDefaultCfg;
`endif
  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);
  localparam int PeerBufWords = 512;
  localparam int Window = 64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  // SETTINGS
  int max_payload = 256;
  int min_len = 1;
  int max_len = 600;
  int ready_pct = 100;  // PHY transmit ready
  int up_valid_pct = 100;
  int corrupt_permil = 0;  // frames the peer takes as received in error
  int lose_permil = 0;  // control words lost on their way to the sender
  int channel_delay = 64;
  int afc_frames = 4;
  int afc_timer = 64;
  int afc_refresh = 2048;
  int nac_timer = 512;
  int deliver_pct = 100;  // peer delivery rate per cycle
  int replay_timer = 1024;
  int replay_limit = 4;
  int req_permil = 0;  // own AFC and NAC words requested per cycle while up

  // DUT PORTS
  link_cfg_t cfg;
  link_state_e state = LinkDown;
  logic session = 1'b0;
  logic flush = 1'b0;
  logic session_afc = 1'b0;
  logic [WordWidth-1:0] up_data = '0;
  logic [KeepWidth-1:0] up_keep = '0;
  logic up_last = 1'b0;
  logic up_valid = 1'b0;
  logic up_ready;
  logic wr;
  logic [BufAddrWidth-1:0] wr_addr;
  logic [WordWidth-1:0] wr_data;
  logic rd;
  logic [BufAddrWidth-1:0] rd_addr;
  logic [WordWidth-1:0] rd_data;
  logic push_valid;
  logic push_ready;
  logic [BufAddrWidth-1:0] push_addr;
  bytes_t push_bytes;
  logic push_first;
  logic push_last;
  logic free_valid;
  frame_words_t free_words;
  rx_ctrl_t rx_ctrl = '0;
  ctrl_req_t ctrl_req = '0;
  logic init_sent;
  logic nac_sent;
  logic afc_sent;
  logic [WordWidth-1:0] phy_data;
  logic phy_ctrl;
  logic phy_valid;
  logic phy_ready = 1'b1;
  logic busy;
  logic protocol_error;
  logic replay_limit_hit;
  logic [7:0] unacked;
  logic [7:0] table_count;
  logic [3:0] no_progress;
  credit_t credit_left;
  seq_t next_seq;
  seq_t oldest_seq;
  link_events_t framer_events;
  link_events_t sender_events;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.max_payload = bytes_t'(max_payload);
    cfg.afc_frames = 5'(afc_frames);
    cfg.replay_timer = timer_t'(replay_timer);
    cfg.replay_limit = 4'(replay_limit);
  end

  mo_link_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .max_payload_i(cfg.max_payload),
      .link_up_i    (state == LinkUp),
      .flush_i      (flush),
      .run_i        (1'b1),
      .up_data_i    (up_data),
      .up_keep_i    (up_keep),
      .up_last_i    (up_last),
      .up_valid_i   (up_valid),
      .up_ready_o   (up_ready),
      .buf_wr_o     (wr),
      .buf_wr_addr_o(wr_addr),
      .buf_wr_data_o(wr_data),
      .push_valid_o (push_valid),
      .push_ready_i (push_ready),
      .push_addr_o  (push_addr),
      .push_bytes_o (push_bytes),
      .push_first_o (push_first),
      .push_last_o  (push_last),
      .free_valid_i (free_valid),
      .free_words_i (free_words),
      .events_o     (framer_events)
  );

  mo_ram_2p #(
      .Width(WordWidth),
      .Depth(Cfg.BufWords)
  ) u_replay_buf (
      .clk_i    (clk),
      .rd_req_i (rd),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_req_i (wr),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  mo_link_sender #(
      .Cfg(Cfg)
  ) u_sender (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cfg_i                (cfg),
      .state_i              (state),
      .session_i            (session),
      .flush_i              (flush),
      .session_afc_i        (session_afc),
      .push_valid_i         (push_valid),
      .push_ready_o         (push_ready),
      .push_addr_i          (push_addr),
      .push_bytes_i         (push_bytes),
      .push_first_i         (push_first),
      .push_last_i          (push_last),
      .free_valid_o         (free_valid),
      .free_words_o         (free_words),
      .buf_rd_o             (rd),
      .buf_rd_addr_o        (rd_addr),
      .buf_rd_data_i        (rd_data),
      .rx_ctrl_i            (rx_ctrl),
      .ctrl_req_i           (ctrl_req),
      .init_sent_o          (init_sent),
      .nac_sent_o           (nac_sent),
      .afc_sent_o           (afc_sent),
      .phy_data_o           (phy_data),
      .phy_ctrl_o           (phy_ctrl),
      .phy_valid_o          (phy_valid),
      .phy_ready_i          (phy_ready),
      .busy_o               (busy),
      .protocol_error_o     (protocol_error),
      .replay_limit_o       (replay_limit_hit),
      .unacked_o            (unacked),
      .table_count_o        (table_count),
      .replays_no_progress_o(no_progress),
      .credit_left_o        (credit_left),
      .next_seq_o           (next_seq),
      .oldest_seq_o         (oldest_seq),
      .events_o             (sender_events)
  );

  // REFERENCE CODING
  // Written bit by bit from the word formats, apart from the package.
  function automatic logic [31:0] ref_crc32(input logic [31:0] crc, input logic [63:0] word);
    for (int i = 63; i >= 0; i--) begin
      if (crc[31] ^ word[i]) crc = {crc[30:0], 1'b0} ^ 32'h04C1_1DB7;
      else crc = {crc[30:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [15:0] ref_crc16(input logic [63:0] word);
    logic [15:0] crc = 16'hFFFF;
    for (int i = 63; i >= 16; i--) begin
      if (crc[15] ^ word[i]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
      else crc = {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [63:0] ref_seal(input logic [63:0] word);
    word[15:0] = ref_crc16(word);
    return word;
  endfunction

  function automatic logic [63:0] ref_afc(input int seq, input int limit);
    return ref_seal({8'hC1, 8'(seq), 16'(limit), 32'h0});
  endfunction

  function automatic logic [63:0] ref_nac(input int seq);
    return ref_seal({8'hE6, 8'(seq), 48'h0});
  endfunction

  function automatic logic [63:0] ref_init(input int words, input bit heard);
    return ref_seal({8'h9A, 16'(words), heard, 39'h0});
  endfunction

  function automatic int ref_charge(input int bytes);
    int words = (bytes + 7) / 8;
    return (words < 8) ? 8 : words;
  endfunction

  // UPPER SOURCE
  class Packet;
    byte unsigned data[$];
    int session;
  endclass

  Packet to_send                [$];
  Packet expected               [$];
  Packet drv_pkt;
  int    drv_pos = 0;
  bit    drv_in_packet = 1'b0;
  bit    drv_cut = 1'b0;
  int    session_id = 0;
  int    last_beat_cycle = -1;
  int    packets_accepted = 0;
  int    packets_cut = 0;
  bit    flush_in_packet = 1'b0;

  task automatic queue_packet(input int length);
    Packet p = new();
    for (int i = 0; i < length; i++) p.data.push_back(8'($urandom));
    to_send.push_back(p);
  endtask

  task automatic drive_beat();
    logic [63:0] data = '0;
    int left = drv_pkt.data.size() - drv_pos;
    int count = (left < 8) ? left : 8;
    for (int i = 0; i < 8; i++) begin
      data[i*8+:8] = (i < count) ? drv_pkt.data[drv_pos+i] : 8'($urandom);
    end
    up_data <= data;
    up_last <= (left <= 8);
    // Keep on a middle beat is ignored, and a full last beat may come as zero.
    if (left > 8) up_keep <= 8'($urandom);
    else if (count == 8 && $urandom_range(1)) up_keep <= 8'h00;
    else up_keep <= 8'((1 << count) - 1);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // A packet partly taken when the link goes down is cut.
      if (flush) begin
        flush_in_packet = drv_in_packet;
        if (drv_in_packet) drv_cut = 1'b1;
      end
      if (up_valid && up_ready) begin
        if (!drv_in_packet && state != LinkUp) fail("first beat of a packet taken while not up");
        if (!drv_in_packet) drv_pkt.session = session_id;
        drv_in_packet = !up_last;
        drv_pos += 8;
        if (up_last) begin
          last_beat_cycle = cycle;
          if (drv_cut) packets_cut++;
          else begin
            expected.push_back(drv_pkt);
            packets_accepted++;
          end
          drv_cut = 1'b0;
          drv_pkt = null;
        end
      end
      if (!up_valid || up_ready) begin
        if (drv_pkt == null && to_send.size() != 0) begin
          drv_pkt = to_send.pop_front();
          drv_pos = 0;
        end
        if (drv_pkt != null && $urandom_range(99) < up_valid_pct) begin
          up_valid <= 1'b1;
          drive_beat();
        end else begin
          up_valid <= 1'b0;
        end
      end
    end
  end

  // OWN CONTROL REQUESTS
  logic [63:0] expected_ctrl    [$];
  bit          want_init = 1'b0;
  bit          want_afc = 1'b0;
  int          inits_taken = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (init_sent) inits_taken++;
      if (init_sent) expected_ctrl.push_back(ref_init(ctrl_req.buf_size, ctrl_req.heard));
      if (nac_sent) expected_ctrl.push_back(ref_nac(ctrl_req.nac_seq));
      if (afc_sent) expected_ctrl.push_back(ref_afc(ctrl_req.afc_seq, ctrl_req.afc_limit));
      ctrl_req.buf_size <= credit_t'(PeerBufWords);
      if (want_init) ctrl_req.init <= 1'b1;
      if (want_afc) ctrl_req.afc <= 1'b1;
      want_init = 1'b0;
      want_afc  = 1'b0;
      if (init_sent) ctrl_req.init <= 1'b0;
      if (nac_sent) ctrl_req.nac <= 1'b0;
      if (afc_sent) ctrl_req.afc <= 1'b0;
      // Contents may move while a word waits, and the word carries those of its own cycle.
      if ($urandom_range(3) == 0) begin
        ctrl_req.nac_seq   <= seq_t'($urandom);
        ctrl_req.afc_seq   <= seq_t'($urandom);
        ctrl_req.afc_limit <= credit_t'($urandom);
        ctrl_req.heard     <= 1'($urandom);
      end
      if (state == LinkUp && $urandom_range(999) < req_permil) begin
        if ($urandom_range(1) && !nac_sent) ctrl_req.nac <= 1'b1;
        else if (!afc_sent) ctrl_req.afc <= 1'b1;
      end
      if (flush) begin
        ctrl_req.nac  <= 1'b0;
        ctrl_req.afc  <= 1'b0;
        ctrl_req.init <= 1'b0;
      end
    end
  end

  // PEER
  typedef struct {
    bit afc;
    int seq;
    int limit;
    int due;
  } chan_word_t;

  chan_word_t         chan_q                                                [  $];
  bit                 peer_up = 1'b0;
  bit                 peer_quiet = 1'b0;  // no acknowledgment at all
  bit                 peer_hold = 1'b0;  // no AFC or NAC of its own
  int                 peer_expected = 0;
  bit                 nac_out = 1'b0;
  int                 nac_age = 0;
  int                 since_afc = 0;
  int                 unreported_age = -1;
  int                 refresh_age = 0;
  int                 delivered = 0;  // charge delivered, words
  int                 pending_charge                                        [  $];
  int                 limit_given = 0;
  int                 limit_cycle = 0;
  int                 pushes = 0;  // frames pushed in the session
  int                 push_history                                          [  8];
  int                 pushes_ago = 0;  // as four cycles ago
  int                 sent_charge = 0;
  int                 newest_sent = -1;  // numbers counted without wrapping
  byte unsigned       frame_bytes                                           [256] [$];
  bit           [1:0] frame_flags                                           [256];
  byte unsigned       assembly                                              [  $];
  int                 frames_new = 0;
  int                 frames_replayed = 0;
  int                 frames_new_total = 0;
  int                 link_words_seen = 0;
  int                 frames_committed = 0;
  int                 packets_delivered = 0;
  int                 packets_lost = 0;
  int                 payload_words = 0;
  int                 control_words = 0;

  function automatic void send_ctrl(input bit afc, input int seq, input int limit, input bit lossy);
    chan_word_t w;
    if (lossy && $urandom_range(999) < lose_permil) return;
    w.afc   = afc;
    w.seq   = seq & 8'hFF;
    w.limit = limit;
    w.due   = cycle + channel_delay;
    chan_q.push_back(w);
  endfunction

  function automatic void peer_afc();
    send_ctrl(1'b1, peer_expected - 1, PeerBufWords + delivered, 1'b1);
    since_afc = 0;
    unreported_age = -1;
    refresh_age = 0;
  endfunction

  function automatic void peer_reset();
    chan_q.delete();
    peer_expected = 0;
    nac_out = 1'b0;
    nac_age = 0;
    since_afc = 0;
    unreported_age = -1;
    refresh_age = 0;
    delivered = 0;
    pending_charge.delete();
    limit_given = 0;
    sent_charge = 0;
    frames_new = 0;
    pushes = 0;
    push_history = '{default: 0};
    newest_sent = -1;
    assembly.delete();
  endfunction

  // A replay that starts or skips at a frame boundary may cost that boundary a cycle.
  int redirect_cycle = -100;

  always @(posedge clk) begin
    if (rx_ctrl.afc || rx_ctrl.nac || sender_events.replay_start) redirect_cycle = cycle;
    if (push_valid && push_ready && !flush) pushes++;
    push_history[cycle%8] = pushes;
    pushes_ago = push_history[(cycle+4)%8];
  end

  // Channel to the sender's control input, one word per cycle
  always @(posedge clk) begin
    rx_ctrl <= '0;
    if (chan_q.size() != 0 && chan_q[0].due <= cycle) begin
      chan_word_t w;
      w = chan_q.pop_front();
      if (w.afc) begin
        rx_ctrl.afc   <= 1'b1;
        rx_ctrl.limit <= credit_t'(w.limit);
        if (w.limit > limit_given) begin
          limit_given = w.limit;
          limit_cycle = cycle;
        end
      end else begin
        rx_ctrl.nac <= 1'b1;
      end
      rx_ctrl.seq <= seq_t'(w.seq);
    end
  end

  // Delivery and the peer's own timers
  always @(posedge clk) begin
    if (peer_up && !peer_quiet && !peer_hold) begin
      if (pending_charge.size() != 0 && $urandom_range(99) < deliver_pct) begin
        delivered += pending_charge.pop_front();
        if (unreported_age < 0) unreported_age = 0;
      end
      if (unreported_age >= 0) unreported_age++;
      refresh_age++;
      if (since_afc >= afc_frames || unreported_age >= afc_timer || refresh_age >= afc_refresh) begin
        peer_afc();
      end
      if (nac_out) begin
        nac_age++;
        if (nac_age >= nac_timer) begin
          send_ctrl(1'b0, peer_expected, 0, 1'b1);
          nac_age = 0;
        end
      end
    end
  end

  function automatic void peer_frame(input int seq, input int bytes, input bit first,
                                     input bit last, input byte unsigned data[$], input bit bad);
    int newest_mod = newest_sent & 8'hFF;
    int behind = (newest_mod - seq) & 8'hFF;
    // New or replayed, by number
    if (seq == ((newest_sent + 1) & 8'hFF)) begin
      newest_sent++;
      frames_new++;
      frames_new_total++;
      sent_charge += ref_charge(bytes);
      if (sent_charge > limit_given) begin
        fail($sformatf("frame %0d sent beyond credit (%0d > %0d)", seq, sent_charge, limit_given));
      end
      frame_bytes[seq] = data;
      frame_flags[seq] = {first, last};
    end else if (newest_sent >= 0 && behind < Window) begin
      frames_replayed++;
      if (frame_bytes[seq] != data || frame_flags[seq] != {first, last}) begin
        fail($sformatf("replayed frame %0d differs from its first sending", seq));
      end
    end else begin
      fail($sformatf("frame %0d out of order, newest sent %0d", seq, newest_mod));
    end
    if (!peer_up || peer_quiet) return;

    // Receive checks of the peer
    if (!bad && seq == (peer_expected & 8'hFF)) begin
      peer_expected++;
      nac_out = 1'b0;
      frames_committed++;
      since_afc++;
      if (unreported_age < 0) unreported_age = 0;
      pending_charge.push_back(ref_charge(bytes));
      if (first != (assembly.size() == 0)) fail($sformatf("frame %0d first flag %0d", seq, first));
      foreach (data[i]) assembly.push_back(data[i]);
      if (last) begin
        Packet p;
        while (expected.size() != 0 && expected[0].session < session_id) begin
          void'(expected.pop_front());
          packets_lost++;
        end
        if (expected.size() == 0) fail("packet delivered that was never sent");
        else begin
          p = expected.pop_front();
          if (p.data != assembly) begin
            fail($sformatf(
                 "packet %0d differs (%0d bytes, %0d expected)",
                 packets_delivered,
                 assembly.size(),
                 p.data.size()
                 ));
          end
          packets_delivered++;
        end
        assembly.delete();
      end
      if (!peer_hold && since_afc >= afc_frames) peer_afc();
    end else if (!bad && ((peer_expected - seq) & 8'hFF) <= Window
                 && ((peer_expected - seq) & 8'hFF) != 0) begin
      if (!peer_hold) peer_afc();
    end else if (!nac_out && !peer_hold) begin
      send_ctrl(1'b0, peer_expected, 0, 1'b1);
      nac_out = 1'b1;
      nac_age = 0;
    end
  endfunction

  // PHY MONITOR
  bit          mon_in_frame = 1'b0;
  int          mon_seq;
  int          mon_bytes;
  bit          mon_first;
  bit          mon_last;
  logic [31:0] mon_crc;
  logic [63:0] mon_words           [$];
  int          start_cycle         [$];  // cycles of start words first offered, with their numbers
  int          start_seq           [$];
  bit          offered_q = 1'b0;
  int          gaps = 0;
  bit          gap_watch = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      // First cycle of each offered word
      if (phy_valid && !offered_q && phy_ctrl && phy_data[63:56] == 8'h07) begin
        start_cycle.push_back(cycle);
        start_seq.push_back(int'(phy_data[55:48]));
      end
      offered_q <= phy_valid && !phy_ready;
      if (mon_in_frame && phy_ready && !phy_valid) fail("idle cycle inside a frame");
      if (mon_in_frame && !busy) fail("busy low inside a frame");
    end
  end

  always @(posedge clk) begin
    if (rst_n && gap_watch) begin
      if (!phy_valid) gaps++;
      gap_watch = 1'b0;
    end
    if (rst_n && phy_valid && phy_ready) begin
      logic [7:0] kind;
      kind = phy_data[63:56];
      if (!mon_in_frame) begin
        if (!phy_ctrl) fail("payload word between frames");
        else if (kind == 8'h07) begin
          mon_in_frame = 1'b1;
          mon_seq = int'(phy_data[55:48]);
          mon_bytes = int'(phy_data[47:40]) + 1;
          mon_first = phy_data[39];
          mon_last = phy_data[38];
          if (phy_data[37:0] != '0) fail("start word reserved bits set");
          mon_crc = ref_crc32(32'hFFFF_FFFF, phy_data);
          mon_words.delete();
        end else if (kind == 8'hC1 || kind == 8'hE6 || kind == 8'h9A) begin
          control_words++;
          if (kind != 8'h9A) link_words_seen++;
          if (expected_ctrl.size() == 0) fail($sformatf("control word %h not asked for", phy_data));
          else begin
            logic [63:0] want;
            want = expected_ctrl.pop_front();
            if (want != phy_data) fail($sformatf("control word %h, expected %h", phy_data, want));
          end
        end else begin
          fail($sformatf("word %h between frames", phy_data));
        end
      end else if (!phy_ctrl) begin
        mon_words.push_back(phy_data);
        mon_crc = ref_crc32(mon_crc, phy_data);
        payload_words++;
      end else if (kind != 8'h38) begin
        fail($sformatf("control word %h inside frame %0d", phy_data, mon_seq));
        mon_in_frame = 1'b0;
      end else begin
        byte unsigned data[$];
        bit bad;
        data.delete();
        mon_in_frame = 1'b0;
        if (phy_data[31:0] != mon_crc || phy_data[55:32] != '0) begin
          fail($sformatf("end word of frame %0d: %h, CRC expected %h", mon_seq, phy_data, mon_crc));
        end
        if (mon_words.size() != (mon_bytes + 7) / 8) begin
          fail($sformatf(
               "frame %0d has %0d words for %0d bytes", mon_seq, mon_words.size(), mon_bytes));
        end
        if (mon_bytes > max_payload || (!mon_last && mon_bytes != max_payload)) begin
          fail($sformatf(
               "frame %0d of %0d bytes with MAX_PAYLOAD %0d", mon_seq, mon_bytes, max_payload));
        end
        foreach (mon_words[w]) begin
          for (int b = 0; b < 8; b++) begin
            if (w * 8 + b < mon_bytes) data.push_back(mon_words[w][b*8+:8]);
            else if (mon_words[w][b*8+:8] != 8'h00) fail($sformatf("frame %0d padding", mon_seq));
          end
        end
        bad = ($urandom_range(999) < corrupt_permil);
        peer_frame(mon_seq, mon_bytes, mon_first, mon_last, data, bad);
        // The next word follows at once while more frames wait and credit allows.
        gap_watch = (pushes_ago > frames_new) && (limit_given - sent_charge >= 40)
            && (cycle - limit_cycle > 40) && (cycle - redirect_cycle > 4) && state == LinkUp
            && !peer_quiet;
      end
    end
  end

  // EVENTS
  int replays_started = 0;
  int frames_sent_events = 0;
  int frames_replayed_events = 0;
  int link_words_events = 0;  // AFC and NAC
  int replay_limit_pulses = 0;
  int protocol_errors = 0;
  int tx_discard_frames = 0;
  int tx_discard_packets = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      replays_started += int'(sender_events.replay_start);
      frames_sent_events += int'(sender_events.frame_sent);
      frames_replayed_events += int'(sender_events.frame_replayed);
      link_words_events += int'(sender_events.afc_sent) + int'(sender_events.nac_sent);
      replay_limit_pulses += int'(replay_limit_hit);
      protocol_errors += int'(protocol_error);
      tx_discard_frames += int'(sender_events.tx_discard_frames);
      tx_discard_packets += int'(framer_events.tx_discard_packet);
    end
  end

  int last_discard = 0;
  bit last_packet_discard = 1'b0;

  always @(posedge clk) begin
    if (flush) begin
      last_discard <= 0;
      last_packet_discard <= 1'b0;
    end else begin
      if (sender_events.tx_discard_frames != 0) begin
        last_discard <= int'(sender_events.tx_discard_frames);
      end
      if (framer_events.tx_discard_packet) last_packet_discard <= 1'b1;
    end
  end

  // SEQUENCES
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  task automatic bring_up();
    int start = cycle;
    int inits;
    @(posedge clk);
    state   <= LinkInit;
    session <= 1'b1;
    session_id++;
    peer_reset();
    @(posedge clk);
    session <= 1'b0;
    inits = inits_taken;
    want_init = 1'b1;
    while (inits_taken == inits) @(posedge clk);
    wait_cycles(10);
    state <= LinkUp;
    session_afc <= 1'b1;
    peer_up  = 1'b1;
    want_afc = 1'b1;
    // The first AFC of the session
    peer_afc();
    while (limit_given == 0 && cycle < start + 1000) @(posedge clk);
  endtask

  task automatic link_down();
    int held;
    @(posedge clk);
    state <= LinkDown;
    flush <= 1'b1;
    session_afc <= 1'b0;
    peer_up = 1'b0;
    chan_q.delete();
    @(posedge clk);
    flush <= 1'b0;
    held = int'(table_count) + int'(push_valid);
    wait_cycles(3);
    if (last_discard != held) fail($sformatf("%0d frames discarded, %0d held", last_discard, held));
    if (last_packet_discard != flush_in_packet) fail("packet discard event wrong");
    while (busy) @(posedge clk);
    wait_cycles(8);
    repeat (200) begin
      @(posedge clk);
      if (phy_valid) fail("word offered after the link went down");
    end
    if (table_count != 0 || unacked != 0) fail("frame table not empty after link down");
  endtask

  task automatic wait_drained(input int limit);
    int start = cycle;
    while ((to_send.size() != 0 || drv_pkt != null || table_count != 0 || busy)
           && cycle < start + limit) begin
      @(posedge clk);
    end
    if (cycle >= start + limit) begin
      fail($sformatf("not drained: %0d to send, %0d in the table", to_send.size(), table_count));
    end
  endtask

  task automatic send_random(input int count);
    for (int i = 0; i < count; i++) queue_packet($urandom_range(max_len, min_len));
  endtask

  // TESTS
  task automatic test_traffic(input int count);
    int start;
    bring_up();
    start = cycle;
    send_random(count);
    wait_drained(4000 * count);
    $display("traffic: %0d packets, %0d frames new, %0d replayed, %0d replays, %0d cycles",
             packets_delivered, frames_new, frames_replayed, replays_started, cycle - start);
    $display("traffic: %0d payload words, %0d control words, %0d gaps between frames",
             payload_words, control_words, gaps);
    if (ready_pct == 100 && gaps != 0) fail($sformatf("%0d idle cycles between frames", gaps));
  endtask

  task automatic test_throughput();
    int start;
    int words_before;
    bring_up();
    max_payload = 256;
    for (int i = 0; i < 16; i++) queue_packet(8192);
    wait_cycles(600);
    start = cycle;
    words_before = payload_words;
    wait_cycles(3000);
    $display("throughput: %0d payload words in 3000 cycles (%0d.%0d%%), %0d gaps",
             payload_words - words_before, (payload_words - words_before) * 100 / 3000,
             ((payload_words - words_before) * 1000 / 3000) % 10, gaps);
    // Two framing words per 32 payload words and an AFC per four frames
    if ((payload_words - words_before) * 1000 < 3000 * 900) fail("payload below 90% of cycles");
    if (gaps != 0) fail($sformatf("%0d idle cycles between frames", gaps));
    wait_drained(200000);
  endtask

  task automatic test_latency();
    int beat;
    int worst = 0;
    bring_up();
    for (int i = 0; i < 20; i++) begin
      wait_cycles($urandom_range(300, 100));
      start_cycle.delete();
      start_seq.delete();
      queue_packet(32);
      while (start_cycle.size() == 0) @(posedge clk);
      beat = last_beat_cycle;
      if (start_cycle[0] - beat > worst) worst = start_cycle[0] - beat;
    end
    $display("latency: 32-byte packet start word at most %0d cycles after its last beat", worst);
    if (worst > 8) fail($sformatf("start word %0d cycles after the last beat", worst));
  endtask

  // A NAC on an idle port, then during a long frame
  task automatic test_replay_latency();
    int nac_at;
    int worst_idle = 0;
    int worst_busy = 0;
    bring_up();
    for (int i = 0; i < 10; i++) begin
      peer_hold = 1'b1;
      send_random(3);
      wait_drained_sent();
      wait_cycles(20);
      start_cycle.delete();
      start_seq.delete();
      @(posedge clk);
      send_ctrl(1'b0, int'(oldest_seq), 0, 1'b0);
      chan_q[$].due = cycle;
      while (!rx_ctrl.nac) @(posedge clk);
      nac_at = cycle;
      while (start_cycle.size() == 0 && cycle < nac_at + 100) @(posedge clk);
      if (start_cycle.size() == 0) fail("no replay after a NAC");
      else begin
        if (start_seq[0] != int'(oldest_seq)) fail("replay from the wrong frame");
        if (start_cycle[0] - nac_at > worst_idle) worst_idle = start_cycle[0] - nac_at;
      end
      peer_hold = 1'b0;
      peer_afc();
      wait_drained(5000);
    end
    // Long frame on the port when the NAC comes
    for (int i = 0; i < 10; i++) begin
      peer_hold = 1'b1;
      queue_packet(256);
      wait_drained_sent();
      wait_cycles(20);
      queue_packet(256);
      while (!(phy_valid && phy_ctrl && phy_data[63:56] == 8'h07)) @(posedge clk);
      wait_cycles($urandom_range(20));
      start_cycle.delete();
      start_seq.delete();
      send_ctrl(1'b0, int'(oldest_seq), 0, 1'b0);
      chan_q[$].due = cycle;
      while (!rx_ctrl.nac) @(posedge clk);
      nac_at = cycle;
      while (start_cycle.size() == 0 && cycle < nac_at + 100) @(posedge clk);
      if (start_cycle.size() == 0) fail("no replay after a NAC");
      else if (start_cycle[0] - nac_at > worst_busy) worst_busy = start_cycle[0] - nac_at;
      peer_hold = 1'b0;
      peer_afc();
      wait_drained(5000);
    end
    $display(
        "replay latency: start word %0d cycles after the NAC on an idle port, %0d behind a frame",
        worst_idle, worst_busy);
    if (worst_idle > 6) fail($sformatf("replay start %0d cycles after the NAC", worst_idle));
    if (worst_busy > 40) fail($sformatf("replay start %0d cycles after the NAC", worst_busy));
  endtask

  task automatic wait_drained_sent();
    int start = cycle;
    while ((to_send.size() != 0 || drv_pkt != null || push_valid || table_count != unacked || busy)
           && cycle < start + 5000) begin
      @(posedge clk);
    end
  endtask

  // NAC rules: replay from the NAC, an origin NAC ignored, a new NAC restarting
  task automatic test_nac_rules();
    int starts;
    bring_up();
    peer_hold   = 1'b1;
    max_payload = 64;
    for (int i = 0; i < 10; i++) queue_packet(64);
    wait_drained_sent();
    if (unacked != 10) fail($sformatf("%0d frames unacknowledged, 10 expected", unacked));
    start_seq.delete();
    starts = replays_started;
    send_ctrl(1'b0, 3, 0, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(12);
    // The same number again while the replay runs
    send_ctrl(1'b0, 3, 0, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(12);
    send_ctrl(1'b0, 7, 0, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(400);
    if (replays_started - starts != 2) fail($sformatf("%0d replays", replays_started - starts));
    begin
      string got = "";
      foreach (start_seq[i]) got = {got, $sformatf(" %0d", start_seq[i])};
      $display("nac rules: replayed%s", got);
      if (start_seq.size() < 4 || start_seq[0] != 3 || start_seq[$] != 9) fail("replay order");
      // Frames 7 to 9 end the sequence once the second NAC has taken over
      if (start_seq.size() >= 3 && !(start_seq[$-2] == 7 && start_seq[$-1] == 8)) fail("restart");
    end
    // Next new: asks for nothing, and no protocol error
    start_seq.delete();
    starts = replays_started;
    send_ctrl(1'b0, 10, 0, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(50);
    if (replays_started != starts || start_seq.size() != 0) fail("NAC of the next frame replayed");
    // An AFC during a replay skips acknowledged frames
    start_seq.delete();
    send_ctrl(1'b0, 0, 0, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(8);
    send_ctrl(1'b1, 5, PeerBufWords, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(300);
    begin
      string got = "";
      foreach (start_seq[i]) got = {got, $sformatf(" %0d", start_seq[i])};
      $display("nac rules: replayed after an AFC%s", got);
      foreach (start_seq[i]) begin
        if (start_seq[i] >= 1 && start_seq[i] <= 5 && i > 0) fail("acknowledged frame replayed");
      end
      if (start_seq.size() == 0 || start_seq[$] != 9) fail("replay did not reach the newest frame");
    end
    if (oldest_seq != 6) fail($sformatf("oldest %0d after the AFC", oldest_seq));
    if (protocol_errors != 0) fail("protocol error in the NAC rules");
    peer_hold = 1'b0;
    peer_afc();
    wait_drained(5000);
  endtask

  // Window edges and protocol errors
  task automatic expect_error(input bit afc, input int seq, input int limit, input bit error,
                              input string what);
    int errors_before = protocol_errors;
    send_ctrl(afc, seq, limit, 1'b0);
    chan_q[$].due = cycle;
    wait_cycles(6);
    if ((protocol_errors != errors_before) != error) begin
      fail($sformatf(
           "%s: protocol error %0d, expected %0d", what, protocol_errors - errors_before, error));
    end
  endtask

  task automatic test_protocol();
    for (int round = 0; round < 8; round++) begin
      bring_up();
      peer_hold   = 1'b1;
      max_payload = 8;
      for (int i = 0; i < 6; i++) queue_packet(8);
      wait_drained_sent();
      // Frames 0 to 5 sent, none acknowledged; the limit given is PeerBufWords
      case (round)
        0: expect_error(1'b1, 255, PeerBufWords, 1'b0, "AFC oldest less one");
        1: expect_error(1'b1, 5, PeerBufWords, 1'b0, "AFC newest");
        2: expect_error(1'b1, 6, PeerBufWords, 1'b1, "AFC past newest");
        3: expect_error(1'b1, 254, PeerBufWords, 1'b1, "AFC below the window");
        4: expect_error(1'b0, 6, 0, 1'b0, "NAC next new");
        5: expect_error(1'b0, 7, 0, 1'b1, "NAC past next new");
        6: expect_error(1'b1, 255, PeerBufWords - 1, 1'b1, "limit moved back");
        7: begin
          expect_error(1'b1, 2, PeerBufWords + 32767, 1'b0, "limit up by 32767");
          expect_error(1'b0, 2, 0, 1'b1, "NAC below the window");
        end
        default: ;
      endcase
      link_down();
    end
    // AFCs outside the session are ignored
    bring_up();
    session_afc <= 1'b0;
    wait_cycles(2);
    expect_error(1'b1, 77, 5, 1'b0, "AFC outside the session");
    session_afc <= 1'b1;
    link_down();
  endtask

  task automatic test_replay_limit();
    bring_up();
    peer_quiet   = 1'b1;
    replay_timer = 300;
    queue_packet(100);
    while (replay_limit_pulses == 0 && cycle < 20000) @(posedge clk);
    $display("replay limit: %0d replays before the limit, limit %0d", replays_started,
             replay_limit);
    if (replay_limit_pulses != 1) fail("no replay limit pulse");
    if (replays_started != replay_limit) fail($sformatf("%0d replays", replays_started));
    wait_cycles(2000);
    if (replay_limit_pulses != 1 || replays_started != replay_limit)
      fail("replays after the limit");
    link_down();
    peer_quiet = 1'b0;
    bring_up();
    send_random(5);
    wait_drained(20000);
  endtask

  task automatic test_flush(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      bring_up();
      send_random($urandom_range(12, 2));
      wait_cycles($urandom_range(1500, 20));
      link_down();
      to_send.delete();
      // The cut packet is drained by the framer with ready high.
      while (drv_in_packet) @(posedge clk);
    end
    bring_up();
    send_random(20);
    wait_drained(100000);
    $display("flush: %0d rounds, %0d frames and %0d packets discarded, %0d packets lost", rounds,
             tx_discard_frames, tx_discard_packets, packets_lost);
    if (tx_discard_packets != packets_cut) fail("packet discards do not match cut packets");
  endtask

  // MAIN
  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sender_basic";
    void'($urandom(seed));
    void'($value$plusargs("MAX_PAYLOAD=%d", max_payload));
    reset_dut();
    case (test_name)
      "sender_basic": test_traffic(200);
      "sender_small_frames": begin
        max_payload = 8;
        max_len = 200;
        test_traffic(300);
      end
      "sender_backpressure": begin
        ready_pct = 60;
        up_valid_pct = 70;
        max_payload = 64;
        req_permil = 20;
        test_traffic(200);
      end
      "sender_errors": begin
        corrupt_permil = 50;
        lose_permil = 100;
        replay_limit = 15;
        replay_timer = 300;
        nac_timer = 300;
        req_permil = 5;
        test_traffic(300);
      end
      "sender_credit": begin
        deliver_pct = 3;
        max_payload = 128;
        test_traffic(150);
      end
      "sender_throughput": test_throughput();
      "sender_latency": test_latency();
      "sender_replay_latency": test_replay_latency();
      "sender_nac_rules": test_nac_rules();
      "sender_protocol": test_protocol();
      "sender_replay_limit": test_replay_limit();
      "sender_flush": test_flush(12);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    // Own requests stop so that every word taken has left by the final checks.
    req_permil = 0;
    wait_cycles(50);
    while (expected.size() != 0 && expected[0].session < session_id) begin
      void'(expected.pop_front());
      packets_lost++;
    end
    if (expected.size() != 0) fail($sformatf("%0d packets not delivered", expected.size()));
    if (packets_delivered + packets_lost != packets_accepted) begin
      fail($sformatf(
           "%0d packets accepted, %0d delivered, %0d lost",
           packets_accepted,
           packets_delivered,
           packets_lost
           ));
    end
    if (test_name != "sender_flush" && test_name != "sender_protocol"
        && test_name != "sender_replay_limit" && packets_lost != 0) begin
      fail($sformatf("%0d packets lost", packets_lost));
    end
    // Every frame and word counted by the events has reached the port.
    if (frames_sent_events != frames_new_total || frames_replayed_events != frames_replayed
        || link_words_events != link_words_seen) begin
      fail($sformatf(
           "events: %0d sent, %0d replayed, %0d AFC or NAC; seen %0d, %0d, %0d",
           frames_sent_events,
           frames_replayed_events,
           link_words_events,
           frames_new_total,
           frames_replayed,
           link_words_seen
           ));
    end
    if (expected_ctrl.size() != 0)
      fail($sformatf("%0d control words not sent", expected_ctrl.size()));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  // PHY READY
  always @(posedge clk) phy_ready <= ($urandom_range(99) < ready_pct);

  initial begin
    #100ms;
    $fatal(1, "timeout");
  end

endmodule
