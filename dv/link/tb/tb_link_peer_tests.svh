// HELPERS
function automatic int plusarg_int(string name, int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

task automatic wait_for(ref int counter, input int target, input int limit, input string what);
  int waited = 0;
  while (counter < target && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(counter >= target, $sformatf("%s: %0d of %0d after %0d cycles", what, counter, target, limit
        ));
endtask

task automatic wait_until(longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

// The peer counts as heard only on an INIT that reaches the block INIT_TIMER or
// more cycles after its first INIT of the phase left. A word pushed now
// arrives one channel latency later.
task automatic wait_quiet_time(longint unsigned first_init);
  wait_until(first_init + dut_init_timer - link_latency);
endtask

task automatic cause_expect(bit [7:0] bits, string what);
  bit [31:0] value;
  reg_read(RegIntCause, value);
  check((value[7:0] & bits) == bits, $sformatf(
        "%s: INT_CAUSE 0x%02x lacks 0x%02x", what, value[7:0], bits));
endtask

task automatic start_link(int replay_timer = 1024, int nac_timer = 512, int afc_refresh = 2048,
                          int max_payload = 256, int replay_limit = 4, bit auto_restart = 1'b0);
  phy_tx_stall_percent = plusarg_int("TXSTALL", 0);
  rx_gap_percent = plusarg_int("RXGAP", 0);
  up_tx_gap_percent = plusarg_int("UPGAP", 0);
  up_tx_odd_keep = plusarg_int("ODDKEEP", 0) != 0;
  dut_reset();
  set_timers(.replay_timer(replay_timer), .nac_timer(nac_timer), .afc_refresh(afc_refresh),
             .max_payload(max_payload), .replay_limit(replay_limit));
  bring_up(auto_restart);
endtask

task automatic traffic(int to_peer, int to_dut, int min_bytes, int max_bytes);
  for (int i = 0; i < to_peer; i++) dut_send(rand_range(min_bytes, max_bytes));
  for (int i = 0; i < to_dut; i++) peer_queue_packet(rand_range(min_bytes, max_bytes));
endtask

// Counters of a clean run, both ways
task automatic clean_counters();
  counter_expect(CntCrcErrors, 0, "CRC_ERRORS");
  counter_expect(CntFrameErrors, 0, "FRAME_ERRORS");
  counter_expect(CntSeqErrors, 0, "SEQ_ERRORS");
  counter_expect(CntCtrlErrors, 0, "CTRL_ERRORS");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
  counter_expect(CntRxDiscards, 0, "RX_DISCARDS");
  counter_expect(CntTxDiscards, 0, "TX_DISCARDS");
endtask

// The peer may drive a word while the counter is read, and counters lag their events.
task automatic driven_counter_expect(int index, int kind, string what);
  bit [31:0] value;
  int earlier = driven_good[kind];
  wait_cycles(4);
  read_counter(index, value);
  check(value >= earlier && value <= driven_good[kind], $sformatf(
        "counter %s reads %0d, the peer gave %0d to %0d", what, value, earlier, driven_good[kind]));
endtask

task automatic finish_checks();
  bit [31:0] value;
  drain();
  wait_cycles(300);
  reg_expect(RegStatus, 32'h0000_0002, 32'h00FF_FF03, "STATUS when drained");
  check_tx_counters();

  // Credit and numbers once both ways are idle
  check(dut_last_limit == ((BufWords + peer_charged) & 16'hFFFF), $sformatf(
        "last AFC limit %0d, expected the buffer plus %0d words taken", dut_last_limit, peer_charged
        ));
  reg_read(RegCredit, value);
  check(value[31:16] == ((BufWords + peer_charged) & 16'hFFFF), $sformatf(
        "CREDIT limit advertised %0d", value[31:16]));
  check(value[15:0] == credit_diff(driven_limit, dut_charged), $sformatf(
        "CREDIT peer credit left %0d, expected %0d",
        value[15:0],
        credit_diff(
            driven_limit, dut_charged
        )
        ));
  reg_read(RegSeq, value);
  check(value[7:0] == dut_next_new && value[15:8] == dut_next_new && value[23:16] == peer_oldest,
        $sformatf(
        "SEQ 0x%06x, expected next and oldest %0d, expected receive %0d",
        value[23:0],
        dut_next_new,
        peer_oldest
        ));
  if (dut_sessions == 1) begin
    driven_counter_expect(CntAfcsReceived, KindAfc, "AFCS_RECEIVED");
    driven_counter_expect(CntNacsReceived, KindNac, "NACS_RECEIVED");
  end
  counter_expect(CntFramesReceived, peer_frames_sent_total(), "FRAMES_RECEIVED");
endtask

function automatic int peer_frames_sent_total();
  return peer_frames_sent;
endfunction

function automatic string seq_text();
  string text = "";
  foreach (seq_log[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", seq_log[i])};
  return text;
endfunction

// A whole frame of random bytes, outside the peer's own numbering
function automatic void push_loose_frame(int seq, int count, bit first, bit last);
  tb_link_peer_frame frame = new;
  frame.seq   = seq;
  frame.count = count;
  frame.first = first;
  frame.last  = last;
  for (int w = 0; w < frame.words(); w++) begin
    bit [63:0] word = {rand_u32(), rand_u32()};
    for (int b = 0; b < 8; b++) if (8 * w + b >= count) word[8*b+:8] = 8'h00;
    frame.payload.push_back(word);
  end
  push_frame(frame);
endfunction

// BRING-UP
task automatic test_bringup_basic();
  bit [31:0] value;
  longint unsigned first_init;
  peer_auto = 1'b0;
  dut_reset();
  reg_expect(RegId, 32'h4D4F_4C4B, '1, "ID");
  reg_expect(RegVersion, 32'h0001_0000, '1, "VERSION");
  state_expect(LinkDown, 0, "after reset");
  reg_write(RegIntEnable, 32'hFF);

  // Frames in Down are dropped and counted, and no packet is taken from the upper side.
  push_loose_frame(0, 40, 1'b1, 1'b1);
  dut_send(64);
  wait_cycles(link_latency + 40);
  counter_expect(CntRxDiscards, 1, "RX_DISCARDS after a frame in Down");
  check(dut_tx_expect.size() == 0, "upper packet taken while Down");
  check(seen_inits == 0 && seen_afcs == 0, "block sent a word while Down");
  enable();

  // INIT with the flag clear goes out at once
  wait_for(seen_inits, 1, 40, "first INIT");
  first_init = dut_last_init_cycle;
  check(seen_inits_heard == 0, "first INIT has the heard flag set");
  state_expect(LinkInit, -1, "after enable");
  check(irq, "no interrupt for INIT");

  // Frames and NACs in Init are dropped.
  push_loose_frame(0, 40, 1'b1, 1'b1);
  push_word(make_nac(0), 1'b1);
  wait_cycles(link_latency + 40);
  counter_expect(CntRxDiscards, 2, "RX_DISCARDS after a frame in Init");
  check(dut_tx_expect.size() == 0, "upper packet taken in Init");
  check(seen_nacs == 0, "NAC for a frame in Init");

  // An AFC before the peer is heard takes nothing up
  push_word(make_afc(8'hFF, 600), 1'b1);
  wait_cycles(100);
  state_expect(LinkInit, -1, "after an early AFC");
  check(seen_afcs == 0, "block sent AFC before hearing the peer");

  // Hearing the peer sends INIT with the flag at once
  wait_quiet_time(first_init);
  push_word(make_init(700, 1'b0), 1'b1);
  wait_for(seen_inits_heard, 1, link_latency + 40, "INIT with the heard flag");
  state_expect(LinkInit, -1, "after hearing the peer");
  reg_expect(RegPeer, 700, 32'hFFFF, "PEER");

  // The flagged INIT takes the link up with an AFC
  push_word(make_init(BufWords, 1'b1), 1'b1);
  wait_for(seen_afcs, 1, link_latency + 40, "AFC on going up");
  check(dut_last_ack == 8'hFF && dut_last_limit == BufWords, $sformatf(
        "AFC on going up carries %0d and %0d", dut_last_ack, dut_last_limit));
  state_expect(LinkUp, -1, "after the flagged INIT");
  cause_expect(8'h03, "bring-up");

  // No data frame before an AFC of the session
  wait_cycles(400);
  check(seen_new_frames == 0, "block sent a frame before receiving an AFC of the session");
  reg_expect(RegStatus, 32'h0001_0002, 32'h00FF_FF03, "STATUS with one frame waiting");

  push_word(make_afc(8'hFF, 600), 1'b1);
  wait_for(seen_new_frames, 1, link_latency + 60, "first frame after the AFC");
  wait_cycles(20);
  reg_expect(RegCredit, 32'h0200_0000 | (600 - 8), '1, "CREDIT");
  reg_expect(RegSeq, 32'h0000_0001, 32'h00FF_FFFF, "SEQ with frame 0 unacknowledged");
  reg_expect(RegStatus, 32'h0001_0102, 32'h00FF_FF03, "STATUS with frame 0 unacknowledged");

  push_word(make_afc(0, 600), 1'b1);
  wait_cycles(link_latency + 20);
  reg_expect(RegSeq, 32'h0000_0101, 32'h00FF_FFFF, "SEQ with frame 0 acknowledged");
  reg_expect(RegStatus, 32'h0000_0002, 32'h00FF_FF03, "STATUS with nothing unacknowledged");
  check(dut_tx_expect.size() == 0, "packet not carried");
  check_tx_counters();
  counter_expect(CntAfcsReceived, 3, "AFCS_RECEIVED");
  counter_expect(CntAfcsSent, 1, "AFCS_SENT");
  counter_expect(CntFramesSent, 1, "FRAMES_SENT");
  counter_expect(CntRxDiscards, 2, "RX_DISCARDS");
  counter_expect(CntFramesReceived, 0, "FRAMES_RECEIVED");
  counter_expect(CntCrcErrors, 0, "CRC_ERRORS");
  counter_expect(CntFrameErrors, 0, "FRAME_ERRORS");
  counter_expect(CntTxDiscards, 0, "TX_DISCARDS");
endtask

// An INIT that reaches the block before its first INIT has left does not count.
task automatic test_bringup_stale_init();
  longint unsigned first_init;
  peer_auto = 1'b0;
  dut_reset();

  // The INIT period may run from the phase's start, before the held first INIT left.
  check_init_period = 1'b0;
  phy_tx_hold = 1'b1;
  enable();
  wait_cycles(4);
  push_word(make_init(BufWords, 1'b1, 3, 1), 1'b1);
  wait_cycles(link_latency + 40);
  state_expect(LinkInit, -1, "stale INIT");
  check(seen_inits == 0, "INIT left with ready low");
  phy_tx_hold = 1'b0;
  wait_for(seen_inits, 1, 20, "first INIT");
  first_init = dut_last_init_cycle;
  wait_cycles(200);
  check(seen_inits_heard == 0, "stale INIT made the peer heard");

  // An AFC cannot bring an end up that has not heard the peer
  push_word(make_afc(8'hFF, BufWords), 1'b1);
  wait_cycles(link_latency + 40);
  state_expect(LinkInit, -1, "AFC before the peer is heard");
  check(seen_afcs == 0, "AFC sent in Init");

  wait_quiet_time(first_init);
  push_word(make_init(BufWords, 1'b0), 1'b1);
  wait_for(seen_inits_heard, 1, link_latency + 40, "INIT with the heard flag");
  push_word(make_init(BufWords, 1'b1), 1'b1);
  wait_for(seen_afcs, 1, link_latency + 40, "AFC on going up");
  state_expect(LinkUp, -1, "after the handshake");
endtask

// INITs lost both ways, recovered by INIT_TIMER on both ends
task automatic test_bringup_init_lost();
  dut_reset();
  set_timers(.init_timer(300));
  peer_init_period = 450;
  lose_next(KindInit);  // first INIT of the block
  fault_next(KindInit, FaultDrop);  // first INIT of the peer
  peer_start();
  enable();
  wait_for(seen_inits, 2, 400, "INIT resent");
  wait_state(LinkUp, 4000, "bring-up with INITs lost");
  wait_cycles(200);
  check(peer_state == PeerUp, "peer not up");

  // A flagged INIT of the peer lost as well
  reg_write(RegCtrl, 0);
  wait_state(LinkDown, 2000, "disable");
  state_expect(LinkDown, 1, "disable");
  peer_auto = 1'b1;
  peer_start();
  fault_next(KindInit, FaultDrop, 1);
  enable();
  wait_state(LinkUp, 6000, "bring-up with a flagged INIT lost");
  traffic(8, 8, 1, 600);
  finish_checks();
endtask

// The ends leave reset far apart, each way round.
task automatic test_bringup_staggered();
  // Peer first: its INITs are lost while the block is in reset
  @(negedge clk);
  dut_reset_n = 1'b0;
  peer_init_period = 700;
  peer_start();
  wait_cycles(3000);
  dut_reset();
  set_timers(.init_timer(500));
  enable();
  wait_state(LinkUp, 3000, "peer first");
  traffic(4, 4, 1, 300);
  drain();

  // Block first: it sends INIT every INIT_TIMER until the peer starts
  peer_auto = 1'b0;
  dut_reset();
  set_timers(.init_timer(500));
  enable();
  wait_cycles(2400);
  check(seen_inits >= 4 && seen_inits <= 6, $sformatf(
        "%0d INITs in 2400 cycles with INIT_TIMER 500", seen_inits));
  check(seen_inits_heard == 0, "heard flag without a peer");

  // The block goes up on the flagged INIT and sends AFC at once, so the peer
  // does not wait for a refresh.
  peer_auto = 1'b1;
  peer_start();
  wait_for(seen_afcs, 1, 400, "AFC on going up");
  wait_state(LinkUp, 400, "block first");
  traffic(4, 4, 1, 300);
  drain();

  // Peer loses the AFC of going up and is answered on its next flagged INIT.
  peer_auto = 1'b1;
  dut_reset();
  set_timers(.init_timer(500));
  peer_init_period = 300;
  lose_next(KindAfc);
  lose_next(KindInit, 1);
  peer_start();
  enable();
  wait_state(LinkUp, 3000, "AFC of going up lost");
  wait_for(seen_afcs, 2, 1000, "AFC answering the flagged INIT");
  check(peer_state == PeerUp, "peer not up after its flagged INIT");
  traffic(4, 4, 1, 300);
  finish_checks();
endtask

// LOST ACKNOWLEDGMENTS
// AFC lost with a frame unacknowledged, recovered by the replay timer
task automatic test_afc_lost_replay();
  longint unsigned sent_at;
  peer_afc_refresh = 1_000_000;
  start_link(.replay_timer(600));
  fault_next(KindAfc, FaultDrop);
  dut_send(100);
  wait_for(seen_new_frames, 1, 200, "frame");
  sent_at = cycle;
  wait_for(seen_replays, 1, 800, "replay on the replay timer");
  check(cycle - sent_at >= 600 - 4 && cycle - sent_at <= 600 + 80, $sformatf(
        "replay %0d cycles after the frame, REPLAY_TIMER 600", cycle - sent_at));
  wait_cycles(200);
  check(peer_duplicates == 1, $sformatf("peer saw %0d duplicates", peer_duplicates));
  reg_expect(RegStatus, 32'h0000_0002, 32'h0000_FF03, "STATUS after the replay");
  counter_expect(CntReplays, 1, "REPLAYS");
  counter_expect(CntFramesReplayed, 1, "FRAMES_REPLAYED");
  cause_expect(8'h20, "replay");
  finish_checks();
  clean_counters();
endtask

// Credit-raising AFC lost with nothing unacknowledged, recovered by the refresh
task automatic test_afc_lost_credit();
  int sent;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 24;  // three small frames
  peer_afc_refresh = 1500;
  start_link();
  for (int i = 0; i < 10; i++) dut_send(64);
  wait_cycles(1000);
  check(seen_new_frames == 3, $sformatf("%0d frames sent with credit for 3", seen_new_frames));
  reg_expect(RegCredit, 32'h0, 32'h0000_FFFF, "CREDIT with no credit left");
  sent = seen_new_frames;

  // The AFC that raises the credit is lost; the refresh carries it.
  peer_limit_value = 80;
  fault_next(KindAfc, FaultDrop);
  peer_send_afc();
  wait_cycles(600);
  check(seen_new_frames == sent, "frames sent on a lost AFC");
  wait_for(seen_new_frames, 10, 2000, "frames after the refresh");
  peer_limit_hold = 1'b0;
  finish_checks();
endtask

// The block's own AFC lost while the peer waits for credit, recovered by AFC_REFRESH
task automatic test_afc_lost_refresh();
  int afcs;
  longint unsigned last_afc;
  start_link(.afc_refresh(700));
  peer_afc_refresh = 1_000_000;
  up_rx_hold = 1'b1;
  for (int i = 0; i < 24; i++) peer_queue_packet(256);
  wait_cycles(3000);
  check(peer_frames_sent == 16, $sformatf(
        "peer sent %0d frames into a 512-word buffer", peer_frames_sent));
  check(peer_sent_count == 0, "frames in the buffer not acknowledged");

  // Every AFC that raises the limit while the buffer drains is lost.
  lose_afcs  = 1'b1;
  up_rx_hold = 1'b0;
  wait_cycles(800);
  check(peer_frames_sent == 16, "peer sent with no AFC taken");
  lose_afcs = 1'b0;
  afcs = seen_afcs;
  last_afc = dut_last_afc_cycle;
  wait_for(seen_afcs, afcs + 1, 800, "AFC refresh");
  check(cycle - last_afc >= 700 - 2 && cycle - last_afc <= 700 + 10, $sformatf(
        "AFC refresh %0d cycles after the last AFC, AFC_REFRESH 700", cycle - last_afc));
  drain();
  wait_cycles(100);
  check(dut_last_limit == ((BufWords + 32 * 24) & 16'hFFFF), $sformatf(
        "final credit limit %0d", dut_last_limit));
  reg_expect(RegCredit, (BufWords + 32 * 24) << 16, 32'hFFFF_0000, "CREDIT limit advertised");
  finish_checks();
  clean_counters();
endtask

// Duplicates after a lost AFC are answered with AFC.
task automatic test_afc_lost_duplicates();
  int afcs;
  start_link(.afc_refresh(60000));
  peer_replay_period = 800;
  lose_next(KindAfc);
  peer_queue_packet(200);
  afcs = seen_afcs;
  wait_cycles(1200);
  check(peer_sent_count == 0, "duplicate not answered");
  counter_expect(CntDuplicates, 1, "DUPLICATES");
  counter_expect(CntFramesReceived, 1, "FRAMES_RECEIVED");
  check(seen_afcs == afcs + 2, $sformatf(
        "%0d AFCs for one frame and one duplicate", seen_afcs - afcs));
  check(up_rx_packets == 1, "packet not delivered once");
  finish_checks();
endtask

// LOST NAC
// NAC lost, resent by NAC_TIMER
task automatic test_nac_lost();
  int nacs;
  start_link(.nac_timer(400));
  peer_replay_enable = 1'b0;
  fault_next(KindPayload, FaultFlip, 3, 17);
  lose_next(KindNac);
  peer_queue_packet(256);
  wait_for(seen_nacs, 2, 1000, "NAC resent");
  wait_cycles(200);
  check(seen_nacs == 2, $sformatf("%0d NACs", seen_nacs));
  counter_expect(CntCrcErrors, 1, "CRC_ERRORS");
  counter_expect(CntNacsSent, 2, "NACS_SENT");
  check(up_rx_packets == 1, "packet not delivered after the NAC");
  finish_checks();
endtask

// NAC to the block lost, recovered by its replay timer
task automatic test_nac_lost_replay();
  longint unsigned sent_at;
  start_link(.replay_timer(700));
  peer_nac_period  = 1_000_000;
  peer_afc_refresh = 1_000_000;
  lose_next(KindPayload);
  fault_next(KindNac, FaultDrop);
  dut_send(256);
  wait_for(seen_new_frames, 1, 200, "frame");
  sent_at = cycle;
  wait_for(seen_replays, 1, 1000, "replay");
  check(cycle - sent_at >= 700 - 4 && cycle - sent_at <= 700 + 80, $sformatf(
        "replay %0d cycles after the frame, REPLAY_TIMER 700", cycle - sent_at));
  counter_expect(CntNacsReceived, 0, "NACS_RECEIVED");
  finish_checks();
endtask

// CORRUPTED WORDS
// Bad control words are dropped with no NAC, no replay and no link down.
task automatic test_corrupt_ctrl();
  bit busy = plusarg_int("BUSY", 0) != 0;
  int nacs;
  start_link();
  if (busy) begin
    traffic(30, 30, 1, 2000);
    wait_cycles(500);
  end else begin
    traffic(2, 2, 1, 100);
    drain();
  end
  nacs = seen_nacs;
  fault_next(KindAfc, FaultFlip, 0, 50);
  peer_send_afc();
  wait_cycles(100);
  fault_next(KindNac, FaultFlip, 0, 49);
  push_word(make_nac(dut_next_new), 1'b1);
  wait_cycles(100);
  fault_next(KindInit, FaultFlip, 0, 39);
  push_word(make_init(BufWords, 1'b1), 1'b1);
  wait_cycles(100);
  push_word({8'h55, 56'h0}, 1'b1);
  wait_cycles(100);
  fault_next(KindAfc, FaultSymbol);
  peer_send_afc();
  wait_cycles(200);
  state_expect(LinkUp, -1, "after bad control words");
  counter_expect(CntCtrlErrors, 5, "CTRL_ERRORS");
  cause_expect(8'h10, "bad control words");
  drain();
  wait_cycles(300);
  check(seen_nacs == nacs, "NAC sent for a bad control word");
  counter_expect(CntReplays, 0, "REPLAYS");
  counter_expect(CntNacsSent, 0, "NACS_SENT");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
  finish_checks();
endtask

// A corrupted start, payload or end word gives one CRC error, one NAC and a replay.
task automatic test_corrupt_frame();
  bit busy = plusarg_int("BUSY", 0) != 0;
  int kinds[3] = '{KindStart, KindPayload, KindEnd};
  int bits[3] = '{48, 33, 5};
  start_link();
  foreach (kinds[k]) begin
    int nacs = seen_nacs;
    if (busy) traffic(10, 10, 100, 3000);
    fault_next(kinds[k], FaultFlip, busy ? 6 : 0, bits[k]);
    peer_queue_packet(busy ? 1500 : 64);
    drain();
    wait_cycles(200);
    check(seen_nacs == nacs + 1, $sformatf(
          "%0d NACs for a corrupted %s word", seen_nacs - nacs, kind_name(kinds[k])));
    counter_expect(CntCrcErrors, k + 1, "CRC_ERRORS");
  end
  state_expect(LinkUp, -1, "after corrupted frames");
  counter_expect(CntFrameErrors, 0, "FRAME_ERRORS");
  counter_expect(CntCtrlErrors, 0, "CTRL_ERRORS");
  finish_checks();
endtask

// Symbol error flag on a frame word and on a control word
task automatic test_symbol_error();
  start_link();
  fault_next(KindPayload, FaultSymbol, 2);
  peer_queue_packet(128);
  drain();
  wait_cycles(200);
  counter_expect(CntCrcErrors, 1, "CRC_ERRORS");
  counter_expect(CntNacsSent, 1, "NACS_SENT");
  fault_next(KindEnd, FaultSymbol);
  peer_queue_packet(16);
  drain();
  wait_cycles(200);
  counter_expect(CntCrcErrors, 2, "CRC_ERRORS");
  fault_next(KindNac, FaultSymbol);
  push_word(make_nac(peer_expected), 1'b1);
  fault_next(KindInit, FaultSymbol);
  push_word(make_init(BufWords, 1'b0), 1'b1);
  wait_cycles(100);
  counter_expect(CntCtrlErrors, 2, "CTRL_ERRORS");
  state_expect(LinkUp, -1, "after symbol errors");
  finish_checks();
endtask

// CREDIT
// The block receives with its upper side stalled: the peer runs out of credit,
// the advertised limit never moves back, and every AFC on the way keeps to it.
task automatic test_credit_stalled();
  start_link(.afc_refresh(150));
  up_rx_stall_percent = 90;
  for (int i = 0; i < 60; i++) peer_queue_packet(rand_range(1, 1200));
  wait_cycles(4000);
  up_rx_hold = 1'b1;
  wait_cycles(3000);
  check(credit_diff(peer_credit_limit, peer_charged) < 40 || peer_cursor >= peer_table.size(),
        "peer not starved with the upper side held");
  up_rx_hold = 1'b0;
  up_rx_stall_percent = 0;
  drain();
  finish_checks();
  clean_counters();
endtask

// The block sends under the peer's credit and resumes when it rises.
task automatic test_credit_starvation();
  peer_limit_hold  = 1'b1;
  peer_limit_value = BufWords;
  start_link();
  for (int i = 0; i < 40; i++) dut_send(rand_range(1, 700));
  wait_cycles(3000);
  check(credit_diff(driven_limit, dut_charged) < 32, "block stopped with credit left");
  for (int step = 1; step <= 8; step++) begin
    peer_limit_value = BufWords + 200 * step;
    peer_send_afc();
    wait_cycles(800);
  end
  peer_limit_value = BufWords + 200 * 8 + 4000;
  peer_send_afc();
  finish_checks();
  clean_counters();
endtask

// SEQUENCE AND WINDOW
task automatic test_seq_wrap();
  bit [31:0] value;
  start_link();
  for (int i = 0; i < 300; i++) begin
    dut_send(rand_range(1, 64));
    peer_queue_packet(rand_range(1, 64));
  end
  finish_checks();
  reg_read(RegSeq, value);
  check(
      value[7:0] == (300 & 8'hFF) && value[15:8] == (300 & 8'hFF) && value[23:16] == (300 & 8'hFF),
      $sformatf("SEQ 0x%06x after 300 frames each way", value[23:0]));
  clean_counters();
endtask

task automatic test_window_full();
  start_link(.replay_timer(65535));
  peer_afc_enable  = 1'b0;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 4000;
  peer_send_afc();
  for (int i = 0; i < 70; i++) dut_send(8);
  wait_cycles(3000);
  check(seen_new_frames == 64, $sformatf("%0d frames sent, window is 64", seen_new_frames));
  reg_expect(RegStatus, 32'h0040_4002, 32'h00FF_FF03, "STATUS with the window full");
  push_word(make_afc(9, 4000), 1'b1);
  wait_cycles(300);
  check(seen_new_frames == 70, $sformatf("%0d frames after 10 were acknowledged", seen_new_frames));
  peer_afc_enable = 1'b1;
  peer_send_afc();
  finish_checks();
endtask

// PROTOCOL ERRORS
task automatic test_protocol_error();
  int kind = plusarg_int("KIND", 0);
  int words;
  bit [63:0] word;
  start_link(.replay_timer(30000));
  peer_afc_enable  = 1'b0;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 2000;
  peer_send_afc();
  for (int i = 0; i < 6; i++) dut_send(40);
  wait_for(seen_new_frames, 6, 500, "frames");
  push_word(make_afc(2, 2000), 1'b1);  // frames 3 to 5 stay unacknowledged
  wait_cycles(100);
  reg_expect(RegSeq, 32'h0000_0306, 32'h0000_FFFF, "SEQ before the error");

  // Accepted edges of the windows first
  push_word(make_afc(2, 2000), 1'b1);
  push_word(make_nac(6), 1'b1);
  wait_cycles(100);
  state_expect(LinkUp, -1, "window edges");
  allow_loss = 1'b1;
  case (kind)
    0: word = make_afc(6, 2000);  // beyond the newest sent
    1: word = make_afc(1, 2000);  // before the oldest less one
    2: word = make_nac(7);  // beyond the next new frame
    3: word = make_nac(2);  // before the oldest unacknowledged
    default: word = make_afc(2, 1999);  // limit moves back
  endcase
  push_word(word, 1'b1);
  wait_cycles(100);
  state_expect(LinkDown, 4, "protocol error");
  counter_expect(CntProtocolErrors, 1, "PROTOCOL_ERRORS");
  counter_expect(CntTxDiscards, 3, "TX_DISCARDS");
  cause_expect(8'hC4, "protocol error");

  // Nothing leaves the block while Down, so pending words and timers are gone.
  words = seen_words;
  wait_cycles(3000);
  check(seen_words == words, $sformatf("%0d words sent while Down", seen_words - words));
  peer_afc_enable = 1'b1;
  peer_limit_hold = 1'b0;

  // Restart and carry traffic again
  peer_start();
  reg_write(RegCtrl, 32'h5);
  wait_state(LinkUp, 5000, "restart");
  allow_loss = 1'b0;
  traffic(10, 10, 1, 500);
  drain();
  state_expect(LinkUp, 4, "after restart");
  counter_expect(CntFramesSent, seen_new_frames, "FRAMES_SENT");
endtask

// REPLAY
// No acknowledgment at all: REPLAY_LIMIT replays, then the link goes down.
task automatic test_replay_limit();
  int limit = plusarg_int("LIMIT", 1);
  longint unsigned sent_at;
  start_link(.replay_timer(300), .replay_limit(limit));
  peer_afc_enable = 1'b0;
  peer_nac_enable = 1'b0;
  allow_loss = 1'b1;
  dut_send(24);
  wait_for(seen_new_frames, 1, 200, "frame");
  sent_at = cycle;
  wait_state(LinkDown, 300 * (limit + 3), "replay limit");
  check(seen_replays == limit, $sformatf("%0d replays with REPLAY_LIMIT %0d", seen_replays, limit));
  check(cycle - sent_at >= 300 * (limit + 1) - 4 && cycle - sent_at <= 300 * (limit + 1) + 100,
        $sformatf("link down %0d cycles after the frame", cycle - sent_at));
  state_expect(LinkDown, 3, "replay limit");
  counter_expect(CntReplays, limit, "REPLAYS");
  counter_expect(CntFramesReplayed, limit, "FRAMES_REPLAYED");
  counter_expect(CntTxDiscards, 1, "TX_DISCARDS");
endtask

// One corrupted frame with the smallest allowed timers and a replay limit of 1 (64-cycle channel)
task automatic test_replay_min_timers();
  link_latency = 128;
  peer_nac_period = plusarg_int("PEERNAC", 256);
  peer_replay_period = 256;
  start_link(.replay_timer(256), .nac_timer(256), .replay_limit(1));
  for (int i = 0; i < 30; i++) dut_send(256);
  for (int i = 0; i < 30; i++) peer_queue_packet(256);
  lose_next(KindPayload, 100);
  fault_next(KindPayload, FaultFlip, 100, 3);
  finish_checks();
  state_expect(LinkUp, 0, "one corrupted frame each way");
  counter_expect(CntCrcErrors, 1, "CRC_ERRORS");
endtask

// A NAC during a replay restarts it from its own number, and one naming the
// replay's own start is ignored.
task automatic test_nac_during_replay();
  int first_replayed;
  start_link(.replay_timer(60000));
  peer_afc_enable  = 1'b0;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 4000;
  peer_send_afc();
  for (int i = 0; i < 10; i++) dut_send(256);
  wait_for(seen_new_frames, 10, 1000, "frames");
  wait_cycles(50);
  seq_log.delete();
  push_word(make_nac(2), 1'b1);
  wait_for(seen_replayed_frames, 2, 500, "replay from 2");
  push_word(make_nac(2), 1'b1);  // the replay's own start, ignored
  push_word(make_nac(6), 1'b1);
  wait_cycles(1000);
  // Frame 4 is on the port when the NACs arrive.
  check(seq_text() == "2 3 4 6 7 8 9", $sformatf(
        "replayed frames %s, expected 2 3 4 6 7 8 9", seq_text()));
  counter_expect(CntReplays, 2, "REPLAYS");
  counter_expect(CntNacsReceived, 3, "NACS_RECEIVED");
  peer_afc_enable = 1'b1;
  peer_send_afc();
  finish_checks();
endtask

// A NAC naming the next new frame asks for nothing.
task automatic test_nac_next_new();
  start_link();
  traffic(5, 0, 1, 100);
  drain();
  wait_cycles(100);
  push_word(make_nac(5), 1'b1);
  wait_cycles(300);
  check(seen_replays == 0, "NAC of the next new frame started a replay");
  counter_expect(CntNacsReceived, 1, "NACS_RECEIVED");
  counter_expect(CntReplays, 0, "REPLAYS");
  state_expect(LinkUp, 0, "after the NAC");
  finish_checks();
endtask

// INIT PHASES
// Words of the peer that echo the block's previous phase must not bring it up.
task automatic test_bringup_stale_echo();
  int old_phase;
  int afcs;
  peer_auto = 1'b0;
  dut_reset();
  enable();
  wait_for(seen_inits, 1, 40, "first INIT");
  check(dut_phase_number == 1, $sformatf("first INIT after reset in phase %0d", dut_phase_number));
  wait_quiet_time(dut_last_init_cycle);
  push_word(make_init(BufWords, 1'b0, 7, 0), 1'b1);
  wait_for(seen_inits_heard, 1, link_latency + 40, "INIT with the heard flag");
  check(dut_last_init_echo == 7, $sformatf("INIT echoes %0d, peer phase 7", dut_last_init_echo));
  push_word(make_init(BufWords, 1'b1, 7, 1), 1'b1);
  wait_state(LinkUp, link_latency + 100, "first session");
  check(dut_last_afc_echo == 7, $sformatf("AFC echoes %0d, peer phase 7", dut_last_afc_echo));

  // Restart of the block alone
  old_phase = dut_phase_number;
  reg_write(RegCtrl, 0);
  wait_state(LinkDown, 500, "disable");
  afcs = seen_afcs;
  enable();
  wait_for(dut_sessions, 2, 100, "first INIT of the new phase");
  check(dut_phase_number == old_phase + 1, $sformatf(
        "phase %0d after phase %0d", dut_phase_number, old_phase));

  // The peer's answers to the old phase are still in the channel.
  wait_quiet_time(dut_last_init_cycle);
  push_word(make_init(BufWords, 1'b1, 7, old_phase), 1'b1);
  push_word(make_afc(8'hFF, 600, old_phase), 1'b1);
  wait_cycles(link_latency + 200);
  state_expect(LinkInit, -1, "INIT and AFC echoing the old phase");
  check(seen_afcs == afcs, "block went up on words of the old phase");
  check(seen_inits_heard >= 2 && dut_last_init_echo == 7, $sformatf(
        "block did not answer the peer's INIT, last echo %0d", dut_last_init_echo));
  counter_expect(CntAfcsReceived, 1, "AFCS_RECEIVED with the stale AFC");

  // The answer to the new phase brings it up.
  push_word(make_init(BufWords, 1'b1, 7, dut_phase_number), 1'b1);
  wait_for(seen_afcs, afcs + 1, link_latency + 60, "AFC on going up");
  state_expect(LinkUp, -1, "INIT echoing the new phase");
  dut_send(100);
  wait_cycles(300);
  check(seen_new_frames == 0, "frame sent before an AFC of the new phase");
  push_word(make_afc(8'hFF, 600, dut_phase_number), 1'b1);
  wait_for(seen_new_frames, 1, link_latency + 60, "frame after the AFC of the new phase");
  push_word(make_afc(0, 600, dut_phase_number), 1'b1);
  wait_cycles(link_latency + 40);
  check(dut_tx_expect.size() == 0, "packet not carried");
  counter_expect(CntAfcsReceived, 3, "AFCS_RECEIVED");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
endtask

// In Up an INIT with the heard flag and a new peer phase is a restart of the peer.
task automatic test_up_new_peer_phase();
  int afcs;
  start_link();
  traffic(6, 6, 1, 800);
  drain();
  wait_cycles(200);

  // Only the phase, not the echo, decides a restart.
  push_word(make_init(BufWords, 1'b1, peer_phase, (dut_phase_number + 5) & 8'hFF), 1'b1);
  wait_cycles(link_latency + 100);
  state_expect(LinkUp, 0, "INIT of the kept phase with another echo");

  reg_write(RegIntCause, 32'hFF);
  afcs = seen_afcs;
  push_word(make_init(BufWords, 1'b1, (peer_phase + 1) & 8'hFF, dut_phase_number), 1'b1);
  wait_state(LinkDown, link_latency + 100, "INIT with a new peer phase");
  state_expect(LinkDown, 2, "INIT with a new peer phase");
  cause_expect(8'h04, "INIT with a new peer phase");
  check(seen_afcs == afcs, "block answered an INIT of a new phase with an AFC");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");

  // Both ends start again.
  peer_start();
  reg_write(RegCtrl, 32'h5);
  wait_state(LinkUp, 5000, "restart");
  traffic(6, 6, 1, 800);
  finish_checks();
endtask

// In Up an AFC that echoes another phase is counted and changes nothing.
task automatic test_up_afc_wrong_echo();
  bit [31:0] seq_before, credit_before, seq_after, credit_after, received;
  int other;
  start_link(.replay_timer(4000));
  traffic(4, 4, 1, 500);
  drain();
  peer_afc_enable = 1'b0;
  dut_send(64);
  dut_send(64);
  wait_for(seen_new_frames, seen_new_frames + 2, 400, "frames left unacknowledged");
  wait_cycles(link_latency + 40);
  reg_read(RegSeq, seq_before);
  reg_read(RegCredit, credit_before);
  read_counter(CntAfcsReceived, received);
  other = (dut_phase_number + 9) & 8'hFF;

  // One that would acknowledge both frames with more credit, one outside the window
  push_word(make_afc((dut_next_new - 1) & 8'hFF, (driven_limit + 1000) & 16'hFFFF, other), 1'b1);
  push_word(make_afc((dut_next_new + 20) & 8'hFF, (driven_limit + 2000) & 16'hFFFF, other), 1'b1);
  wait_cycles(link_latency + 40);
  reg_read(RegSeq, seq_after);
  reg_read(RegCredit, credit_after);
  check(
      seq_after[15:0] == seq_before[15:0], $sformatf(
      "SEQ moved from 0x%04x to 0x%04x on AFCs of another phase", seq_before[15:0], seq_after[15:0]
      ));
  check(credit_after[15:0] == credit_before[15:0], $sformatf(
        "credit left moved from %0d to %0d on AFCs of another phase",
        credit_before[15:0],
        credit_after[15:0]
        ));
  counter_expect(CntAfcsReceived, received + 2, "AFCS_RECEIVED");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
  state_expect(LinkUp, 0, "AFCs of another phase");

  peer_afc_enable = 1'b1;
  peer_send_afc();
  traffic(4, 4, 1, 500);
  finish_checks();
endtask

// In Init a new peer phase replaces the kept one and is answered at once.
task automatic test_init_new_phase_replaces();
  int heard_inits;
  peer_auto = 1'b0;
  dut_reset();
  enable();
  wait_for(seen_inits, 1, 40, "first INIT");
  wait_quiet_time(dut_last_init_cycle);
  push_word(make_init(BufWords, 1'b0, 5, 0), 1'b1);
  wait_for(seen_inits_heard, 1, link_latency + 40, "INIT with the heard flag");
  check(dut_last_init_echo == 5, $sformatf("INIT echoes %0d, peer phase 5", dut_last_init_echo));
  wait_cycles(100);

  heard_inits = seen_inits_heard;
  push_word(make_init(BufWords, 1'b0, 9, 0), 1'b1);
  wait_for(seen_inits_heard, heard_inits + 1, link_latency + 40, "INIT for the new peer phase");
  check(dut_last_init_echo == 9, $sformatf("INIT echoes %0d, peer phase 9", dut_last_init_echo));
  state_expect(LinkInit, -1, "new peer phase");

  push_word(make_init(BufWords, 1'b1, 9, dut_phase_number), 1'b1);
  wait_state(LinkUp, link_latency + 100, "INIT echoing the block's phase");
  check(dut_last_afc_echo == 9, $sformatf("AFC echoes %0d, peer phase 9", dut_last_afc_echo));
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
endtask

// INIT WHILE UP
task automatic test_init_while_up();
  bit heard = plusarg_int("HEARD", 1) != 0;
  int afcs;
  start_link(.auto_restart(1'b1));
  traffic(10, 10, 1, 1000);
  if (heard) drain();
  wait_cycles(300);
  afcs = seen_afcs;
  if (heard) begin
    push_word(make_init(BufWords, 1'b1), 1'b1);
    wait_for(seen_afcs, afcs + 1, link_latency + 60, "AFC answering INIT");
    state_expect(LinkUp, 0, "INIT with the heard flag");
  end else begin
    allow_loss = 1'b1;
    peer_start();  // the peer restarts and sends INIT with the flag clear
    wait_for(dut_sessions, 2, 400, "block restarting its session");
    wait_state(LinkUp, 5000, "bring-up after the peer restart");
    state_expect(LinkUp, 2, "peer restart");
    cause_expect(8'h07, "peer restart");
    counter_range(CntRxDiscards, 0, 64, "RX_DISCARDS");
  end
  traffic(10, 10, 1, 1000);
  drain();
endtask

// LINK DOWN WITH THE UPPER SIDE STALLED
task automatic test_down_rx_stalled();
  bit [31:0] discards;
  start_link(.auto_restart(1'b1));
  peer_max_payload = 64;
  up_rx_beat_budget = 5 + 3;  // the first packet and three beats of the second
  peer_new_frame_limit = 1 + 4;
  peer_queue_packet(40);
  peer_queue_packet(5 * 64);
  wait_for(peer_frames_sent, 5, 1000, "frames to the block");
  wait_cycles(300);
  counter_expect(CntFramesReceived, 5, "FRAMES_RECEIVED");

  allow_loss = 1'b1;
  peer_new_frame_limit = 1_000_000;
  peer_start();
  wait_for(dut_sessions, 2, 400, "block restarting its session");
  wait_cycles(100);
  up_rx_beat_budget = -1;
  wait_cycles(100);
  check(up_rx_packets == 1 && up_rx_cut_packets == 1, $sformatf(
        "%0d whole and %0d cut packets upstream", up_rx_packets, up_rx_cut_packets));
  check(last_cut_bytes == 24 || last_cut_bytes == 32, $sformatf(
        "cut packet carried %0d bytes", last_cut_bytes));
  read_counter(CntRxDiscards, discards);
  check(discards >= 3 && discards <= 4, $sformatf(
        "RX_DISCARDS %0d for four committed frames of a cut packet", discards));

  wait_state(LinkUp, 5000, "bring-up after the cut");
  allow_loss = 1'b0;
  for (int i = 0; i < 6; i++) peer_queue_packet(rand_range(1, 400));
  drain();
  check(up_rx_packets == 7, $sformatf("%0d whole packets upstream", up_rx_packets));
endtask

// RESETS
task automatic test_reset_dut();
  bit [31:0] value;
  start_link();
  traffic(40, 40, 1, 2000);
  wait_cycles(3000);
  allow_loss = 1'b1;
  dut_reset_now();
  reg_read_now(RegId, value);
  check(value == 32'h4D4F_4C4B, $sformatf("ID in the first cycle after reset reads 0x%08x", value));
  state_expect(LinkDown, 0, "after reset");
  set_timers();
  enable();
  wait_state(LinkUp, 5000, "bring-up after the reset");
  wait_cycles(200);
  allow_loss = 1'b0;
  traffic(10, 10, 1, 2000);
  drain();
  check(up_rx_packets + up_rx_lost >= 40, "packets missing upstream");
  state_expect(LinkUp, 0, "after the reset");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
endtask

task automatic test_reset_first_cycle();
  bit [31:0] value;
  dut_reset_n = 1'b0;
  wait_cycles(3);
  @(negedge clk);
  dut_reset_n = 1'b1;
  reg_write_now(RegAfcTimer, 32'd100);
  reg_expect(RegAfcTimer, 100, 32'hFFFF, "AFC_TIMER written in the first cycle");
  dut_reset();
  reg_read_now(RegCtrl, value);
  check(value == 0, "CTRL after reset");
  reg_expect(RegAfcTimer, 64, '1, "AFC_TIMER reset value");
  reg_expect(RegMaxPayload, 256, '1, "MAX_PAYLOAD reset value");
  reg_expect(RegAfcFrames, 4, '1, "AFC_FRAMES reset value");
  reg_expect(RegAfcRefresh, 2048, '1, "AFC_REFRESH reset value");
  reg_expect(RegNacTimer, 512, '1, "NAC_TIMER reset value");
  reg_expect(RegReplayTimer, 1024, '1, "REPLAY_TIMER reset value");
  reg_expect(RegInitTimer, 1024, '1, "INIT_TIMER reset value");
  reg_expect(RegReplayLimit, 4, '1, "REPLAY_LIMIT reset value");
  for (int i = 0; i < 16; i++) counter_expect(i, 0, $sformatf("counter %0d after reset", i));
  bring_up();
  traffic(4, 4, 1, 100);
  finish_checks();
endtask

// UPPER SIDE STALLS
task automatic test_rx_long_stalls();
  start_link();
  for (int i = 0; i < 50; i++) peer_queue_packet(rand_range(1, 3000));
  for (int i = 0; i < 10; i++) begin
    up_rx_hold = 1'b1;
    wait_cycles(rand_range(2000, 6000));
    up_rx_hold = 1'b0;
    wait_cycles(rand_range(100, 800));
  end
  drain(400000);
  check(seen_nacs == 0, "NAC with the peer inside its credit");
  finish_checks();
  clean_counters();
endtask

// PAYLOAD SIZES
task automatic test_max_payload();
  int max_payload = plusarg_int("MAX", 256);
  start_link(.max_payload(max_payload));
  peer_max_payload = max_payload;
  for (int i = 0; i < 20; i++) begin
    dut_send(rand_range(1, 3 * max_payload));
    peer_queue_packet(rand_range(1, 3 * max_payload));
  end
  dut_send(max_payload);
  dut_send(max_payload + 1);
  finish_checks();
  clean_counters();
endtask

task automatic test_packet_sizes();
  start_link();
  for (int i = 0; i < 40; i++) begin
    dut_send(1);
    peer_queue_packet(1);
  end
  for (int i = 0; i < 2; i++) begin
    dut_send(32768);
    peer_queue_packet(32768);
  end
  finish_checks();
  clean_counters();
endtask

// FRAME ERRORS
task automatic test_frame_error();
  int kind = plusarg_int("KIND", 0);
  int errors_expected;
  bit [63:0] start;
  bit [63:0] payload[$];
  bit [31:0] value;
  start_link();
  traffic(2, 2, 1, 100);
  drain();
  wait_cycles(100);
  for (int i = 0; i < 8; i++) payload.push_back({rand_u32(), rand_u32()});
  start = make_start(peer_oldest, 64, 1'b1, 1'b1);
  case (kind)
    0: begin  // control word inside a frame, then a stray run
      push_word(start, 1'b1);
      push_word(payload[0], 1'b0);
      push_word(make_afc((peer_expected - 1) & 8'hFF, peer_limit()), 1'b1);
      push_word(payload[1], 1'b0);
      push_word(make_end(start, payload), 1'b1);
      errors_expected = 2;
    end
    1: begin  // start inside a frame
      push_word(start, 1'b1);
      push_word(payload[0], 1'b0);
      errors_expected = 1;
    end
    2: begin  // stray data between frames
      push_word(payload[0], 1'b0);
      push_word(payload[1], 1'b0);
      push_word(make_end(start, payload), 1'b1);
      errors_expected = 1;
    end
    3: begin  // wrong length, short and long, with a good CRC
      bit [63:0] short_payload[$] = payload[0:6];
      bit [63:0] long_payload [$] = payload;
      long_payload.push_back(64'h0);
      push_word(start, 1'b1);
      foreach (short_payload[i]) push_word(short_payload[i], 1'b0);
      push_word(make_end(start, short_payload), 1'b1);
      push_word(start, 1'b1);
      foreach (long_payload[i]) push_word(long_payload[i], 1'b0);
      push_word(make_end(start, long_payload), 1'b1);
      errors_expected = 2;
    end
    4: begin  // no room
      up_rx_hold = 1'b1;
      peer_ignore_credit = 1'b1;
      for (int i = 0; i < 17; i++) peer_queue_packet(256);
      wait_for(peer_frames_sent, 2 + 17, 2000, "frames beyond the credit");
      wait_for(seen_nacs, 1, 200, "NAC for no room");
      up_rx_hold = 1'b0;
      peer_ignore_credit = 1'b0;
      errors_expected = 1;
    end
    default: begin  // good frame with an unexpected number
      bit [63:0] ahead = make_start(peer_oldest + 1, 64, 1'b1, 1'b1);
      push_word(ahead, 1'b1);
      foreach (payload[i]) push_word(payload[i], 1'b0);
      push_word(make_end(ahead, payload), 1'b1);
      errors_expected = 0;
    end
  endcase
  if (kind != 4) peer_queue_packet(64);
  drain();
  wait_cycles(300);
  state_expect(LinkUp, 0, "after a frame error");
  cause_expect(8'h08, "frame error");
  if (kind == 4) counter_range(CntFrameErrors, 1, 3, "FRAME_ERRORS");
  else counter_expect(CntFrameErrors, errors_expected, "FRAME_ERRORS");
  counter_expect(CntCrcErrors, 0, "CRC_ERRORS");
  counter_expect(CntSeqErrors, kind == 5 ? 1 : 0, "SEQ_ERRORS");
  check(seen_nacs >= 1, "no NAC for a frame in error");
  if (kind == 0) driven_counter_expect(CntAfcsReceived, KindAfc, "AFCS_RECEIVED");
  finish_checks();
endtask

// ACKNOWLEDGMENT TIMING
// One AFC per AFC_FRAMES commits when the timer and refresh are out of reach
task automatic test_afc_frames();
  dut_reset();
  reg_write(RegAfcFrames, 3);
  reg_write(RegAfcTimer, 16'hFFFF);
  reg_write(RegAfcRefresh, 16'hFFFF);
  peer_afc_refresh = 1_000_000;
  bring_up();
  wait_cycles(100);
  afc_log.delete();
  for (int i = 0; i < 9; i++) begin
    peer_queue_packet(8);
    wait_cycles(60);
  end
  wait_cycles(200);
  check(afc_text() == "2 5 8", $sformatf("AFCs acknowledged %s, expected 2 5 8", afc_text()));
  counter_expect(CntFramesReceived, 9, "FRAMES_RECEIVED");
endtask

// An AFC AFC_TIMER cycles after a lone commit, and AFC_REFRESH on an idle link
task automatic test_afc_timer();
  longint unsigned intervals[$];
  longint unsigned previous;
  dut_reset();
  reg_write(RegAfcFrames, 16);
  reg_write(RegAfcTimer, 100);
  reg_write(RegAfcRefresh, 16'hFFFF);
  peer_afc_refresh = 1_000_000;
  bring_up();
  for (int i = 0; i < 4; i++) begin
    int afcs;
    wait_cycles(300);
    afcs = seen_afcs;
    peer_queue_packet(rand_range(1, 64));
    wait_for(seen_afcs, afcs + 1, 400, "AFC on the timer");
    check(cycle - end_driven_cycle >= 100 - 2 && cycle - end_driven_cycle <= 100 + 20, $sformatf(
          "AFC %0d cycles after the frame's end word, AFC_TIMER 100", cycle - end_driven_cycle));
    check(afc_log[afc_log.size()-1] == i, $sformatf(
          "AFC acknowledges %0d, expected %0d", afc_log[afc_log.size()-1], i));
  end

  // Refresh alone
  reg_write(RegCtrl, 0);
  wait_state(LinkDown, 1000, "disable");
  reg_write(RegAfcRefresh, 500);
  peer_start();
  enable();
  wait_state(LinkUp, 3000, "bring-up");
  wait_cycles(100);
  previous = dut_last_afc_cycle;
  for (int i = 0; i < 4; i++) begin
    int afcs = seen_afcs;
    wait_for(seen_afcs, afcs + 1, 700, "AFC refresh");
    intervals.push_back(cycle - previous);
    previous = cycle;
  end
  foreach (intervals[i]) begin
    check(intervals[i] >= 500 - 2 && intervals[i] <= 500 + 10, $sformatf(
          "AFC refresh after %0d cycles, AFC_REFRESH 500", intervals[i]));
  end
endtask

function automatic string afc_text();
  string text = "";
  foreach (afc_log[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", afc_log[i])};
  return text;
endfunction

// The first word of a replay within 48 cycles of the NAC, with a 256-byte frame on the port
task automatic test_replay_start();
  longint unsigned slowest = 0;
  start_link(.replay_timer(65535));
  peer_afc_enable  = 1'b0;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 30000;
  peer_send_afc();
  for (int i = 0; i < 100; i++) dut_send(256);
  for (int round = 0; round < 10; round++) begin
    int target;
    int nacs;
    int found = 0;
    int newest;
    longint unsigned nac_at;
    int wait_start = start_log_seq.size();
    for (int waited = 0; waited < 2000 && start_log_seq.size() == wait_start; waited++) begin
      @(posedge clk);
    end
    check(start_log_seq.size() > wait_start, "no frame on the port");
    wait_cycles(rand_range(0, 32));
    target = dut_oldest;
    start_log_seq.delete();
    start_log_cycle.delete();
    nacs = driven_good[KindNac];
    push_word(make_nac(target), 1'b1);
    for (int waited = 0; waited < link_latency + 10 && driven_good[KindNac] <= nacs; waited++) begin
      @(posedge clk);
    end
    check(driven_good[KindNac] > nacs, "NAC not driven");
    nac_at = nac_driven_cycle;
    for (int waited = 0; waited < 200 && !found; waited++) begin
      foreach (start_log_seq[i]) begin
        if (start_log_seq[i] == target && start_log_cycle[i] > nac_at) found = 1;
      end
      @(posedge clk);
    end
    check(found != 0, $sformatf("no replay of frame %0d after its NAC", target));
    foreach (start_log_seq[i]) begin
      if (start_log_seq[i] == target && start_log_cycle[i] > nac_at) begin
        if (start_log_cycle[i] - nac_at > slowest) slowest = start_log_cycle[i] - nac_at;
        check(start_log_cycle[i] - nac_at <= 48, $sformatf(
              "replay of frame %0d started %0d cycles after the NAC",
              target,
              start_log_cycle[i] - nac_at
              ));
        break;
      end
    end

    // Free all but the newest frame so the replay ends at once.
    newest = (dut_next_new - 1) & 8'hFF;
    push_word(make_afc((newest - 1) & 8'hFF, 30000), 1'b1);
  end
  note($sformatf("slowest replay start %0d cycles after the NAC", slowest));
  peer_afc_enable = 1'b1;
  peer_send_afc();
  finish_checks();
endtask

// REGISTERS
task automatic test_registers();
  bit [31:0] value;
  bit [11:0] unmapped[5] = '{12'h02C, 12'h048, 12'h07C, 12'h0C0, 12'hFFC};
  dut_reset();

  // Writes held within range
  reg_write(RegMaxPayload, 100);
  reg_expect(RegMaxPayload, 96, '1, "MAX_PAYLOAD after 100");
  reg_write(RegMaxPayload, 7);
  reg_expect(RegMaxPayload, 8, '1, "MAX_PAYLOAD after 7");
  reg_write(RegMaxPayload, 300);
  reg_expect(RegMaxPayload, 256, '1, "MAX_PAYLOAD after 300");
  reg_write(RegAfcFrames, 0);
  reg_expect(RegAfcFrames, 1, '1, "AFC_FRAMES after 0");
  reg_write(RegAfcFrames, 17);
  reg_expect(RegAfcFrames, 16, '1, "AFC_FRAMES after 17");
  reg_write(RegAfcTimer, 32'h0001_2345);
  reg_expect(RegAfcTimer, 32'h2345, '1, "AFC_TIMER after 0x12345");
  reg_write(RegReplayLimit, 32'h1F);
  reg_expect(RegReplayLimit, 32'hF, '1, "REPLAY_LIMIT after 0x1F");
  reg_write(RegReplayLimit, 0);
  reg_expect(RegReplayLimit, 1, '1, "REPLAY_LIMIT after 0");
  for (int i = 0; i < 5; i++) begin
    reg_write(12'(RegAfcTimer + 4 * i), 0);
    reg_expect(12'(RegAfcTimer + 4 * i), 1, '1, "timer after 0");
  end

  // Byte strobes
  reg_write(RegNacTimer, 32'h0000_1234);
  reg_write(RegNacTimer, 32'h0000_ABCD, 4'b0010);
  reg_expect(RegNacTimer, 32'h0000_AB34, '1, "NAC_TIMER after a strobed write");

  // Read-only and unmapped addresses
  reg_write(RegId, 32'h0);
  reg_expect(RegId, 32'h4D4F_4C4B, '1, "ID after a write");
  foreach (unmapped[i]) begin
    reg_write(unmapped[i], 32'hFFFF_FFFF);
    reg_expect(unmapped[i], 0, '1, "unmapped");
  end

  // Settings held while enabled
  set_timers();
  reg_write(RegIntEnable, 32'h07);
  reg_expect(RegIntEnable, 32'h07, '1, "INT_ENABLE");
  bring_up(1'b1);
  reg_expect(RegCtrl, 32'h3, '1, "CTRL with RESTART reading 0");
  reg_write(RegMaxPayload, 64);
  reg_expect(RegMaxPayload, 256, '1, "MAX_PAYLOAD written while enabled");
  reg_write(RegReplayTimer, 77);
  reg_expect(RegReplayTimer, 1024, '1, "REPLAY_TIMER written while enabled");

  // Causes are cleared by writing 1, and the interrupt follows them.
  reg_expect(RegIntCause, 32'h03, 32'hFF, "INT_CAUSE after bring-up");
  check(irq, "no interrupt with INIT and UP set and enabled");
  reg_write(RegIntCause, 32'h01);
  reg_expect(RegIntCause, 32'h02, 32'hFF, "INT_CAUSE after clearing INIT");
  check(irq, "interrupt low with UP set and enabled");
  reg_write(RegIntEnable, 32'h01);
  wait_cycles(2);
  check(!irq, "interrupt high with no enabled cause");
  reg_write(RegIntCause, 32'hFF);
  reg_expect(RegIntCause, 32'h00, 32'hFF, "INT_CAUSE after clearing all");

  // RESTART in Up is ignored, and ENABLE cleared with RESTART leaves the link Down.
  reg_write(RegCtrl, 32'h7);
  wait_cycles(200);
  state_expect(LinkUp, 0, "RESTART written in Up");
  check(dut_sessions == 1, "RESTART in Up restarted the session");
  reg_write(RegCtrl, 32'h4);
  wait_cycles(300);
  state_expect(LinkDown, 1, "ENABLE cleared with RESTART");
  reg_expect(RegIntCause, 32'h04, 32'hFF, "INT_CAUSE after disable");
  reg_read(RegStatus, value);
  check(value[23:8] == 0, $sformatf("STATUS frame counts 0x%04x when Down", value[23:8]));
  reg_write(RegMaxPayload, 64);
  reg_expect(RegMaxPayload, 64, '1, "MAX_PAYLOAD written while disabled");
endtask

// Restart of the peer in mid-traffic both ways
task automatic test_reset_peer();
  start_link(.auto_restart(1'b1));
  traffic(30, 30, 1, 3000);
  wait_cycles(4000);
  allow_loss = 1'b1;
  peer_start();
  wait_for(dut_sessions, 2, 400, "block restarting its session");
  wait_state(LinkUp, 5000, "bring-up after the peer restart");
  state_expect(LinkUp, 2, "peer restart");
  traffic(10, 10, 1, 3000);
  drain(400000);
  check(up_rx_packets + up_rx_lost + up_rx_cut_packets == 40, $sformatf(
        "%0d whole, %0d cut and %0d lost packets upstream of 40",
        up_rx_packets,
        up_rx_cut_packets,
        up_rx_lost
        ));
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
endtask

// Link down with a packet partly taken from the upper side
task automatic test_down_tx_partial();
  int table_count;
  int state, cause, unacked, no_progress;
  bit [31:0] value;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 64;  // two full frames
  start_link();
  dut_send(32768);
  wait_cycles(3000);
  check(up_tx_queue.size() == 1 && up_tx_offset > 0 && up_tx_offset < 32768, $sformatf(
        "packet not stopped part way, %0d bytes taken", up_tx_offset));
  read_status(state, cause, unacked, table_count, no_progress);
  check(unacked == 0 && table_count >= 1, $sformatf(
        "%0d frames unacknowledged and %0d in the table", unacked, table_count));

  // The credit limit moves back, which takes the link down.
  allow_loss = 1'b1;
  push_word(make_afc((peer_expected - 1) & 8'hFF, 63), 1'b1);
  wait_state(LinkDown, 500, "protocol error");
  for (int i = 0; i < 10000 && up_tx_queue.size() > 0; i++) @(posedge clk);
  check(up_tx_queue.size() == 0, $sformatf(
        "rest of the packet not taken, %0d bytes in", up_tx_offset));
  counter_expect(CntTxDiscards, table_count + 1, "TX_DISCARDS");
  cause_expect(8'h80, "discard");

  // A new packet waits for the link to come up.
  dut_send(100);
  wait_cycles(500);
  check(up_tx_offset == 0 && up_tx_queue.size() == 1, "packet taken while Down");
  peer_limit_hold = 1'b0;
  peer_start();
  reg_write(RegCtrl, 32'h5);
  wait_state(LinkUp, 5000, "restart");
  allow_loss = 1'b0;
  dut_send(500);
  finish_checks();
endtask

// Replays with progress between them do not count toward the limit.
task automatic test_replay_progress();
  int state, cause, unacked, table_count, no_progress;
  start_link(.replay_timer(400), .replay_limit(1));
  peer_afc_enable = 1'b0;
  peer_nac_enable = 1'b0;
  for (int i = 0; i < 8; i++) dut_send(64);
  wait_for(seen_new_frames, 8, 1000, "frames");

  // One frame acknowledged after each replay keeps the link up.
  for (int i = 0; i < 6; i++) begin
    wait_for(seen_replays, i + 1, 700, "replay on the timer");
    wait_cycles(100);
    read_status(state, cause, unacked, table_count, no_progress);
    check(no_progress == 1, $sformatf(
          "%0d replays without progress after replay %0d", no_progress, i + 1));
    push_word(make_afc(i, BufWords), 1'b1);
    wait_cycles(link_latency + 20);
    state_expect(LinkUp, 0, "replay with progress");
  end

  // Without progress the second replay is refused.
  allow_loss = 1'b1;
  wait_state(LinkDown, 1200, "replay limit");
  state_expect(LinkDown, 3, "replay limit");
  counter_expect(CntReplays, 7, "REPLAYS");
endtask

// A start word with the symbol error flag makes one error and one NAC.
task automatic test_symbol_start();
  bit [31:0] crc_errors, ctrl_errors, frame_errors;
  start_link();
  fault_next(KindStart, FaultSymbol);
  peer_queue_packet(200);
  drain();
  wait_cycles(200);
  read_counter(CntCrcErrors, crc_errors);
  read_counter(CntCtrlErrors, ctrl_errors);
  read_counter(CntFrameErrors, frame_errors);
  check(
      crc_errors == 1 && ctrl_errors == 0 && frame_errors == 0
        || crc_errors == 0 && ctrl_errors == 1 && frame_errors == 1,
      $sformatf(
      "CRC_ERRORS %0d, CTRL_ERRORS %0d and FRAME_ERRORS %0d for a flagged start word",
      crc_errors,
      ctrl_errors,
      frame_errors
      ));
  note($sformatf(
       "flagged start word: CRC_ERRORS %0d, CTRL_ERRORS %0d, FRAME_ERRORS %0d",
       crc_errors,
       ctrl_errors,
       frame_errors
       ));
  check(seen_nacs == 1, $sformatf("%0d NACs for a flagged start word", seen_nacs));
  finish_checks();
endtask

// Every register back at its reset value, after power-up and after a reset in mid-traffic
task automatic expect_reset_values(string when);
  reg_expect(RegCtrl, 0, '1, {"CTRL ", when});
  reg_expect(RegStatus, 0, '1, {"STATUS ", when});
  reg_expect(RegCredit, 0, '1, {"CREDIT ", when});
  reg_expect(RegSeq, 0, '1, {"SEQ ", when});
  reg_expect(RegPeer, 0, '1, {"PEER ", when});
  reg_expect(RegIntCause, 0, '1, {"INT_CAUSE ", when});
  reg_expect(RegIntEnable, 0, '1, {"INT_ENABLE ", when});
  reg_expect(RegMaxPayload, 256, '1, {"MAX_PAYLOAD ", when});
  reg_expect(RegReplayLimit, 4, '1, {"REPLAY_LIMIT ", when});
  for (int i = 0; i < 16; i++) counter_expect(i, 0, $sformatf("%0d %s", i, when));
  check(!irq, {"interrupt ", when});
endtask

task automatic test_reset_values();
  dut_reset();
  expect_reset_values("after the first reset");
  set_timers(.max_payload(64), .replay_limit(7));
  reg_write(RegIntEnable, 32'hFF);
  bring_up();
  traffic(20, 20, 1, 2000);
  wait_cycles(2000);
  allow_loss = 1'b1;

  // The peer falls silent, so that no word reaches the block after its reset.
  peer_auto  = 1'b0;
  rx_queue.delete();
  dut_reset();
  expect_reset_values("after a reset in traffic");
endtask

// FRAME TABLE AND CREDIT AROUND LINK DOWN
// Sixteen frames freed by one AFC leave the frame table empty, so going down discards nothing.
task automatic test_table_count_after_afc();
  int state, cause, unacked, table_count, no_progress;
  int afcs_before;
  bit [31:0] discards_before;
  bit [31:0] value;
  dut_reset();
  set_timers(.afc_frames(16));
  peer_afc_refresh = 1_000_000;
  bring_up();
  peer_afc_enable = 1'b0;
  for (int i = 0; i < 16; i++) dut_send(8);
  wait_for(seen_new_frames, 16, 2000, "frames sent");
  wait_cycles(20);
  read_status(state, cause, unacked, table_count, no_progress);
  check(state == LinkUp && unacked == 16 && table_count == 16, $sformatf(
        "before the AFC: state %0d, %0d frames unacknowledged, %0d in the table, expected 2, 16, 16",
        state,
        unacked,
        table_count
        ));
  read_counter(CntTxDiscards, discards_before);

  // One AFC for all sixteen, then STATUS after the register lag
  afcs_before = driven_good[KindAfc];
  peer_afc_enable = 1'b1;
  peer_send_afc();
  for (int i = 0; i < 200 && driven_good[KindAfc] == afcs_before; i++) @(posedge clk);
  check(driven_good[KindAfc] == afcs_before + 1, "AFC not given to the block");
  wait_cycles(8);
  read_status(state, cause, unacked, table_count, no_progress);
  check(state == LinkUp && unacked == 0 && table_count == 0, $sformatf(
        "after the AFC: state %0d, %0d frames unacknowledged, %0d in the table, expected 2, 0, 0",
        state,
        unacked,
        table_count
        ));
  check(dut_oldest == 16, $sformatf("AFC left frame %0d oldest, expected 16", dut_oldest));

  // Down right after, with nothing left to discard
  reg_write(RegCtrl, 32'h0);
  wait_state(LinkDown, 500, "ENABLE cleared");
  wait_cycles(12);
  reg_expect(RegStatus, 32'h0000_0010, 32'h00FF_FF73, "STATUS after ENABLE cleared");
  counter_expect(CntTxDiscards, discards_before, "TX_DISCARDS");
  reg_read(RegIntCause, value);
  check(value[2] && !value[7], $sformatf(
        "INT_CAUSE 0x%02x after going down with an empty table, expected DOWN and no DISCARD",
        value[7:0]
        ));
endtask

// CREDIT keeps its Up values through Down, also once the held packet leaves the buffer.
task automatic test_credit_held_in_down();
  bit [31:0] in_up;
  bit [31:0] value;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 700;
  start_link();
  dut_send(200);
  wait_for(seen_new_frames, 1, 1000, "frame to the peer");

  // One packet committed and held by the upper side
  up_rx_hold = 1'b1;
  peer_queue_packet(100);
  wait_for(peer_frames_sent, 1, 1000, "frame to the block");
  wait_cycles(300);
  counter_expect(CntFramesReceived, 1, "FRAMES_RECEIVED");
  check(up_rx_packets == 0 && up_rx_valid, "held packet not offered upstream");
  reg_read(RegCredit, in_up);
  check(
      in_up[31:16] == BufWords, $sformatf(
      "CREDIT limit advertised %0d in Up with one frame held, expected %0d", in_up[31:16], BufWords
      ));
  check(in_up[15:0] == credit_diff(driven_limit, dut_charged) && in_up[15:0] == 700 - 25, $sformatf(
        "CREDIT peer credit left %0d in Up, expected %0d", in_up[15:0], 700 - 25));

  // Down with the packet still held
  reg_write(RegCtrl, 32'h0);
  wait_state(LinkDown, 500, "ENABLE cleared");
  for (int i = 0; i < 3; i++) begin
    wait_cycles(50);
    reg_read(RegCredit, value);
    check(value == in_up, $sformatf(
          "CREDIT 0x%08x in Down before delivery, was 0x%08x in Up", value, in_up));
  end

  // Delivered in Down, and CREDIT still unchanged
  up_rx_hold = 1'b0;
  for (int i = 0; i < 500 && up_rx_packets == 0; i++) @(posedge clk);
  check(up_rx_packets == 1 && up_rx_cut_packets == 0, $sformatf(
        "%0d whole and %0d cut packets upstream after release", up_rx_packets, up_rx_cut_packets));
  for (int i = 0; i < 3; i++) begin
    wait_cycles(50);
    reg_read(RegCredit, value);
    check(value == in_up, $sformatf(
          "CREDIT 0x%08x in Down after delivery, was 0x%08x in Up", value, in_up));
  end
  state_expect(LinkDown, 1, "after delivery");
endtask

// With the PHY stalled the frame table fills at 64 frames, and going down discards all of them.
task automatic test_table_full_ready();
  int state, cause, unacked, table_count, no_progress;
  int stalled_cycles;
  bit [31:0] discards_before;
  bit [31:0] value;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 4000;
  start_link();
  read_counter(CntTxDiscards, discards_before);
  phy_tx_hold = 1'b1;
  for (int i = 0; i < 70; i++) dut_send(8);
  wait_cycles(2000);

  // Exactly a full table taken, then ready held low
  check(up_tx_packets_taken == 64 && up_tx_offset == 0, $sformatf(
        "%0d packets and %0d bytes taken with the PHY stalled, expected 64 whole packets",
        up_tx_packets_taken,
        up_tx_offset
        ));
  stalled_cycles = 0;
  for (int i = 0; i < 200; i++) begin
    @(posedge clk);
    if (up_tx_valid && !up_tx_ready) stalled_cycles++;
  end
  check(stalled_cycles == 200, $sformatf(
        "up_tx_ready high in %0d of 200 cycles with the table full", 200 - stalled_cycles));
  read_status(state, cause, unacked, table_count, no_progress);
  check(state == LinkUp && table_count == 64, $sformatf(
        "state %0d and %0d frames in the table, expected 2 and 64", state, table_count));

  // Down with the PHY still stalled
  reg_write(RegIntCause, 32'hFF);
  reg_write(RegCtrl, 32'h0);
  wait_state(LinkDown, 500, "ENABLE cleared");
  wait_cycles(12);
  counter_expect(CntTxDiscards, discards_before + 64, "TX_DISCARDS");
  cause_expect(8'h84, "ENABLE cleared with a full table");
  read_status(state, cause, unacked, table_count, no_progress);
  check(state == LinkDown && cause == 1 && unacked == 0 && table_count == 0, $sformatf(
        "state %0d cause %0d, %0d unacknowledged and %0d in the table after going down",
        state,
        cause,
        unacked,
        table_count
        ));
  check(up_tx_packets_taken == 64 && up_tx_offset == 0, $sformatf(
        "%0d packets and %0d bytes taken after going down", up_tx_packets_taken, up_tx_offset));

  // The PHY freed, and nothing more taken or discarded
  phy_tx_hold = 1'b0;
  wait_cycles(500);
  check(up_tx_packets_taken == 64 && up_tx_offset == 0, $sformatf(
        "%0d packets and %0d bytes taken in Down", up_tx_packets_taken, up_tx_offset));
  counter_expect(CntTxDiscards, discards_before + 64, "TX_DISCARDS with the PHY freed");
  // The sender takes words up to four ahead of the port, so with one-beat
  // frames the frame on the port and the one behind it may both go out.
  read_counter(CntFramesSent, value);
  check(value <= 2, $sformatf("FRAMES_SENT %0d after going down with the PHY stalled", value));
endtask

// DISPATCH
// Each test runs in a process of its own. Verilator inlines every task that
// waits into its caller, and one process calling every test grew too large to
// compile.
bit test_ready = 1'b0;
bit test_done = 1'b0;

`define TB_LINK_PEER_TEST(NAME) \
  initial begin \
    wait (test_ready); \
    if (test_name == `"NAME`") begin \
      test_``NAME(); \
      test_done = 1'b1; \
    end \
  end

`TB_LINK_PEER_TEST(bringup_basic)
`TB_LINK_PEER_TEST(bringup_stale_init)
`TB_LINK_PEER_TEST(bringup_init_lost)
`TB_LINK_PEER_TEST(bringup_staggered)
`TB_LINK_PEER_TEST(afc_lost_replay)
`TB_LINK_PEER_TEST(afc_lost_credit)
`TB_LINK_PEER_TEST(afc_lost_refresh)
`TB_LINK_PEER_TEST(afc_lost_duplicates)
`TB_LINK_PEER_TEST(nac_lost)
`TB_LINK_PEER_TEST(nac_lost_replay)
`TB_LINK_PEER_TEST(corrupt_ctrl)
`TB_LINK_PEER_TEST(corrupt_frame)
`TB_LINK_PEER_TEST(symbol_error)
`TB_LINK_PEER_TEST(credit_stalled)
`TB_LINK_PEER_TEST(credit_starvation)
`TB_LINK_PEER_TEST(seq_wrap)
`TB_LINK_PEER_TEST(window_full)
`TB_LINK_PEER_TEST(protocol_error)
`TB_LINK_PEER_TEST(replay_limit)
`TB_LINK_PEER_TEST(replay_min_timers)
`TB_LINK_PEER_TEST(nac_during_replay)
`TB_LINK_PEER_TEST(nac_next_new)
`TB_LINK_PEER_TEST(init_while_up)
`TB_LINK_PEER_TEST(bringup_stale_echo)
`TB_LINK_PEER_TEST(up_new_peer_phase)
`TB_LINK_PEER_TEST(up_afc_wrong_echo)
`TB_LINK_PEER_TEST(init_new_phase_replaces)
`TB_LINK_PEER_TEST(down_rx_stalled)
`TB_LINK_PEER_TEST(reset_dut)
`TB_LINK_PEER_TEST(reset_first_cycle)
`TB_LINK_PEER_TEST(rx_long_stalls)
`TB_LINK_PEER_TEST(max_payload)
`TB_LINK_PEER_TEST(packet_sizes)
`TB_LINK_PEER_TEST(frame_error)
`TB_LINK_PEER_TEST(afc_frames)
`TB_LINK_PEER_TEST(afc_timer)
`TB_LINK_PEER_TEST(replay_start)
`TB_LINK_PEER_TEST(registers)
`TB_LINK_PEER_TEST(reset_peer)
`TB_LINK_PEER_TEST(down_tx_partial)
`TB_LINK_PEER_TEST(replay_progress)
`TB_LINK_PEER_TEST(symbol_start)
`TB_LINK_PEER_TEST(reset_values)
`TB_LINK_PEER_TEST(table_count_after_afc)
`TB_LINK_PEER_TEST(credit_held_in_down)
`TB_LINK_PEER_TEST(table_full_ready)
`TB_LINK_PEER_TEST(rx_missing_first)
`TB_LINK_PEER_TEST(rx_long_frame)
`TB_LINK_PEER_TEST(init_phases)
`TB_LINK_PEER_TEST(nac_meets_timer)
`TB_LINK_PEER_TEST(credit_wrap)
`TB_LINK_PEER_TEST(cause_write_meets_event)
`TB_LINK_PEER_TEST(disable_meets_commit)
`TB_LINK_PEER_TEST(stale_words)
`TB_LINK_PEER_TEST(stale_init_alone)
`TB_LINK_PEER_TEST(stale_min_timer)
`TB_LINK_PEER_TEST(stale_quiet_edge)
`TB_LINK_PEER_TEST(run_tx_cut)
`TB_LINK_PEER_TEST(run_rx_cut)
`TB_LINK_PEER_TEST(run_rx_first_open)
`TB_LINK_PEER_TEST(run_reset_first_cycle)

function automatic bit test_known(string name);
  case (name)
    "bringup_basic": return 1'b1;
    "bringup_stale_init": return 1'b1;
    "bringup_init_lost": return 1'b1;
    "bringup_staggered": return 1'b1;
    "afc_lost_replay": return 1'b1;
    "afc_lost_credit": return 1'b1;
    "afc_lost_refresh": return 1'b1;
    "afc_lost_duplicates": return 1'b1;
    "nac_lost": return 1'b1;
    "nac_lost_replay": return 1'b1;
    "corrupt_ctrl": return 1'b1;
    "corrupt_frame": return 1'b1;
    "symbol_error": return 1'b1;
    "credit_stalled": return 1'b1;
    "credit_starvation": return 1'b1;
    "seq_wrap": return 1'b1;
    "window_full": return 1'b1;
    "protocol_error": return 1'b1;
    "replay_limit": return 1'b1;
    "replay_min_timers": return 1'b1;
    "nac_during_replay": return 1'b1;
    "nac_next_new": return 1'b1;
    "init_while_up": return 1'b1;
    "bringup_stale_echo": return 1'b1;
    "up_new_peer_phase": return 1'b1;
    "up_afc_wrong_echo": return 1'b1;
    "init_new_phase_replaces": return 1'b1;
    "down_rx_stalled": return 1'b1;
    "reset_dut": return 1'b1;
    "reset_first_cycle": return 1'b1;
    "rx_long_stalls": return 1'b1;
    "max_payload": return 1'b1;
    "packet_sizes": return 1'b1;
    "frame_error": return 1'b1;
    "afc_frames": return 1'b1;
    "afc_timer": return 1'b1;
    "replay_start": return 1'b1;
    "registers": return 1'b1;
    "reset_peer": return 1'b1;
    "down_tx_partial": return 1'b1;
    "replay_progress": return 1'b1;
    "symbol_start": return 1'b1;
    "reset_values": return 1'b1;
    "table_count_after_afc": return 1'b1;
    "credit_held_in_down": return 1'b1;
    "table_full_ready": return 1'b1;
    "rx_missing_first": return 1'b1;
    "rx_long_frame": return 1'b1;
    "init_phases": return 1'b1;
    "nac_meets_timer": return 1'b1;
    "credit_wrap": return 1'b1;
    "cause_write_meets_event": return 1'b1;
    "disable_meets_commit": return 1'b1;
    "stale_words": return 1'b1;
    "stale_init_alone": return 1'b1;
    "stale_min_timer": return 1'b1;
    "stale_quiet_edge": return 1'b1;
    "run_tx_cut": return 1'b1;
    "run_rx_cut": return 1'b1;
    "run_rx_first_open": return 1'b1;
    "run_reset_first_cycle": return 1'b1;
    default: return 1'b0;
  endcase
endfunction

`undef TB_LINK_PEER_TEST

// RECEIVE CORNERS AND INIT PHASES
// The peer is driven by hand in these tests, and its frames carry known bytes.
task automatic manual_up(int limit);
  peer_auto = 1'b0;
  dut_reset();
  manual_handshake(limit);
  state_expect(LinkUp, 0, "manual bring-up");
endtask

task automatic manual_handshake(int limit);
  int inits = seen_inits;
  int inits_heard = seen_inits_heard;
  int afcs = seen_afcs;
  enable();
  wait_for(seen_inits, inits + 1, 40, "first INIT");
  wait_quiet_time(dut_last_init_cycle);
  push_word(make_init(BufWords, 1'b0), 1'b1);
  wait_for(seen_inits_heard, inits_heard + 1, link_latency + 40, "INIT with the heard flag");
  push_word(make_init(BufWords, 1'b1), 1'b1);
  wait_for(seen_afcs, afcs + 1, link_latency + 40, "AFC on going up");
  push_word(make_afc(8'hFF, limit), 1'b1);
  wait_cycles(link_latency + 20);
endtask

function automatic void push_packet_frame(int seq, tb_link_peer_packet packet, int offset,
                                          int count, bit first, bit last);
  tb_link_peer_frame frame = new;
  frame.seq   = seq;
  frame.count = count;
  frame.first = first;
  frame.last  = last;
  for (int w = 0; w < frame.words(); w++) begin
    bit [63:0] word = '0;
    for (int b = 0; b < 8 && 8 * w + b < count; b++) word[8*b+:8] = packet.bytes[offset+8*w+b];
    frame.payload.push_back(word);
  end
  push_frame(frame);
endfunction

// Frames that would open a packet without the first flag are committed, dropped
// and counted, and their credit comes back.
task automatic test_rx_missing_first();
  tb_link_peer_packet whole;
  tb_link_peer_packet split;
  tb_link_peer_packet orphan;
  int delivered;
  manual_up(600);
  reg_write(RegIntCause, 32'hFF);
  delivered = up_rx_packets;

  orphan = make_packet(40);
  push_packet_frame(0, orphan, 0, 40, 1'b0, 1'b1);
  split = make_packet(300);
  up_rx_expect.push_back(split);
  push_packet_frame(1, split, 0, 256, 1'b1, 1'b0);
  push_packet_frame(2, split, 256, 44, 1'b0, 1'b1);

  // Tail of a packet whose head never came
  orphan = make_packet(300);
  push_packet_frame(3, orphan, 0, 256, 1'b0, 1'b0);
  push_packet_frame(4, orphan, 256, 44, 1'b0, 1'b1);
  whole = make_packet(70);
  up_rx_expect.push_back(whole);
  push_packet_frame(5, whole, 0, 70, 1'b1, 1'b1);
  wait_cycles(link_latency + 400);

  check(up_rx_expect.size() == 0 && up_rx_packets == delivered + 2, $sformatf(
        "%0d packets delivered, %0d still expected", up_rx_packets - delivered, up_rx_expect.size()
        ));
  counter_expect(CntFramesReceived, 6, "FRAMES_RECEIVED");
  counter_expect(CntRxDiscards, 3, "RX_DISCARDS");
  counter_expect(CntFrameErrors, 0, "FRAME_ERRORS");
  counter_expect(CntSeqErrors, 0, "SEQ_ERRORS");
  reg_expect(RegSeq, 32'h0006_0000, 32'h00FF_0000, "SEQ expected receive number");
  cause_expect(8'h80, "frames dropped for the first flag");

  // Charges 8, 32, 8, 32, 8 and 9 words
  reg_expect(RegCredit, (BufWords + 97) << 16, 32'hFFFF_0000, "CREDIT limit advertised");
  check(dut_last_ack == 5 && dut_last_limit == BufWords + 97, $sformatf(
        "last AFC carries %0d and %0d, expected 5 and %0d",
        dut_last_ack,
        dut_last_limit,
        BufWords + 97
        ));
endtask

// A frame with far more payload words than its byte count has the wrong length.
task automatic test_rx_long_frame();
  tb_link_peer_packet packet;
  bit [63:0] start;
  bit [63:0] payload[$];
  int delivered;
  manual_up(600);
  delivered = up_rx_packets;
  packet = make_packet(64);
  start = make_start(0, 64, 1'b1, 1'b1);
  for (int w = 0; w < 70; w++) begin
    bit [63:0] word = '0;
    if (w < 8) for (int b = 0; b < 8; b++) word[8*b+:8] = packet.bytes[8*w+b];
    payload.push_back(word);
  end
  push_word(start, 1'b1);
  foreach (payload[i]) push_word(payload[i], 1'b0);
  push_word(make_end(start, payload), 1'b1);
  wait_for(seen_nacs, 1, link_latency + 200, "NAC for the long frame");
  check(dut_last_nac == 0, $sformatf("NAC names %0d, expected 0", dut_last_nac));
  counter_expect(CntFramesReceived, 0, "FRAMES_RECEIVED after the long frame");

  up_rx_expect.push_back(packet);
  push_packet_frame(0, packet, 0, 64, 1'b1, 1'b1);
  wait_cycles(link_latency + 200);
  check(up_rx_expect.size() == 0 && up_rx_packets == delivered + 1, "packet not delivered");
  counter_expect(CntFrameErrors, 1, "FRAME_ERRORS");
  counter_expect(CntCrcErrors, 0, "CRC_ERRORS");
  counter_expect(CntFramesReceived, 1, "FRAMES_RECEIVED");
  cause_expect(8'h08, "long frame");
  state_expect(LinkUp, 0, "after the long frame");
endtask

// INITs of an earlier Init phase still waiting at the PHY do not count as the
// first INIT of the next one.
task automatic test_init_phases();
  peer_auto = 1'b0;
  check_init_period = 1'b0;
  dut_reset();
  reg_write(RegInitTimer, 0);
  reg_expect(RegInitTimer, 1, '1, "INIT_TIMER after 0");
  reg_write(RegAfcFrames, 0);
  reg_expect(RegAfcFrames, 1, '1, "AFC_FRAMES after 0");
  reg_write(RegAfcFrames, 20);
  reg_expect(RegAfcFrames, 16, '1, "AFC_FRAMES after 20");
  reg_write(RegIntEnable, 32'hFF);

  phy_tx_hold = 1'b1;
  enable();
  wait_cycles(100);
  state_expect(LinkInit, 0, "Init with the PHY held");
  check(seen_inits == 0, "INIT left with ready low");
  reg_write(RegCtrl, 0);
  wait_state(LinkDown, 100, "disable in Init");
  state_expect(LinkDown, 1, "disable in Init");
  cause_expect(8'h05, "Init and Down");

  // One old INIT leaves, then a peer INIT arrives before this phase's first INIT has left.
  enable();
  wait_cycles(20);
  state_expect(LinkInit, 1, "second Init phase");
  @(posedge clk);
  phy_tx_hold = 1'b0;
  @(posedge clk);
  phy_tx_hold = 1'b1;
  wait_for(seen_inits, 1, 10, "one INIT of the first phase");
  push_word(make_init(BufWords, 1'b0), 1'b1);
  wait_cycles(link_latency + 40);
  phy_tx_hold = 1'b0;
  wait_cycles(200);
  check(seen_inits > 4, $sformatf("%0d INITs with INIT_TIMER 1", seen_inits));
  check(seen_inits_heard == 0,
        "an INIT that came before the phase's first INIT left made the peer heard");
  state_expect(LinkInit, 1, "early peer INIT");

  push_word(make_init(BufWords, 1'b0), 1'b1);
  wait_for(seen_inits_heard, 1, link_latency + 40, "INIT with the heard flag");
  push_word(make_init(BufWords, 1'b1), 1'b1);
  wait_for(seen_afcs, 1, link_latency + 40, "AFC on going up");
  state_expect(LinkUp, 1, "up after the second Init phase");
endtask

// A NAC naming the oldest frame, swept across the cycle in which the replay
// timer runs out, gives exactly one replay from that frame each time.
task automatic test_nac_meets_timer();
  int replay_timer = 300;
  int rounds = 0;
  start_link(.replay_timer(replay_timer));
  peer_afc_enable  = 1'b0;
  peer_nac_enable  = 1'b0;
  peer_limit_hold  = 1'b1;
  peer_limit_value = 4000;
  peer_send_afc();
  wait_cycles(100);
  for (int offset = -12; offset <= 12; offset++) begin
    int oldest = dut_next_new;
    int frames = seen_new_frames;
    int replays = seen_replays;
    longint unsigned first_seen;
    longint push_at;
    wait_cycles(20);
    for (int i = 0; i < 3; i++) dut_send(256);
    wait_for(seen_new_frames, frames + 3, 400, "frames of the round");
    foreach (start_log_seq[i]) if (start_log_seq[i] == oldest) first_seen = start_log_cycle[i];
    push_at = longint'(first_seen) + replay_timer - longint'(link_latency) - 10 + offset;
    while (longint'(cycle) < push_at) @(posedge clk);
    seq_log.delete();
    push_word(make_nac(oldest), 1'b1);
    wait_cycles(200);
    check(seen_replays == replays + 1 && seq_log.size() == 3 && seq_log[0] == oldest, $sformatf(
          "offset %0d: %0d replays, frames %s", offset, seen_replays - replays, seq_text()));
    push_word(make_afc((oldest + 2) & 8'hFF, 4000), 1'b1);
    wait_cycles(link_latency + 40);
    rounds++;
  end
  wait_cycles(2 * replay_timer);
  counter_expect(CntReplays, rounds, "REPLAYS");
  state_expect(LinkUp, 0, "after the NAC rounds");
  peer_afc_enable = 1'b1;
  peer_nac_enable = 1'b1;
  peer_send_afc();
  finish_checks();
endtask

// The advertised limit passes 2^16 within one session.
task automatic test_credit_wrap();
  tb_link_peer_packet packet;
  int frames = 2100;
  int limit;
  manual_up(600);

  // One-frame packets, paced by delivery
  for (int i = 0; i < frames; i += 8) begin
    for (int j = i; j < i + 8 && j < frames; j++) begin
      packet = make_packet(256);
      up_rx_expect.push_back(packet);
      push_packet_frame(j & 8'hFF, packet, 0, 256, 1'b1, 1'b1);
    end
    for (int waited = 0; waited < 2000 && up_rx_expect.size() > 0; waited++) @(posedge clk);
    check(up_rx_expect.size() == 0, $sformatf("frames %0d to %0d not delivered", i, i + 7));
  end
  wait_cycles(200);
  limit = (BufWords + 32 * frames) & 16'hFFFF;
  reg_expect(RegCredit, limit << 16, 32'hFFFF_0000, "CREDIT limit advertised");
  check(dut_last_limit == limit, $sformatf("last AFC limit %0d, expected %0d", dut_last_limit, limit
        ));
  counter_expect(CntFramesReceived, frames, "FRAMES_RECEIVED");
  counter_expect(CntFrameErrors, 0, "FRAME_ERRORS");
endtask

// A bad control word swept across a write of 1 to CTRL_ERROR in INT_CAUSE. The
// cause ends clear while the event comes before the write, and set from the
// cycle of the write on.
task automatic test_cause_write_meets_event();
  bit [63:0] bad = make_afc(8'hFF, 600) ^ 64'h0010_0000;
  bit set[$];
  int first_set = -1;
  int rounds = 46;
  manual_up(600);
  reg_write(RegIntCause, 32'hFF);
  for (int k = 0; k < rounds; k++) begin
    bit [31:0] value;
    int ticket;
    @(posedge clk);
    for (int c = 0; c <= rounds; c++) begin
      if (c == k) push_word(bad, 1'b1);
      if (c == 30) begin
        ticket = reg_issued++;
        reg_requests.push_back('{1'b1, RegIntCause, 32'h10, 4'hF, ticket});
      end
      @(posedge clk);
    end
    while (reg_done <= ticket) @(posedge clk);
    reg_results.delete(ticket);
    wait_cycles(link_latency + 30);
    reg_read(RegIntCause, value);
    set.push_back(value[4]);
    reg_write(RegIntCause, 32'h10);
  end
  foreach (set[i]) begin
    if (set[i] && first_set < 0) first_set = i;
    if (first_set >= 0)
      check(set[i], $sformatf("CTRL_ERROR clear with the event %0d cycles later", i - first_set));
  end
  check(first_set > 0, $sformatf("CTRL_ERROR first set in round %0d", first_set));
  counter_expect(CntCtrlErrors, rounds, "CTRL_ERRORS");
  state_expect(LinkUp, 0, "after the bad control words");
endtask

// ENABLE cleared across the commit of a one-frame packet. Each time the frame is
// either committed and delivered, or dropped and counted, and both happen.
task automatic test_disable_meets_commit();
  tb_link_peer_packet packet;
  int delivered_rounds = 0;
  int rounds = 32;
  manual_up(600);
  allow_loss = 1'b1;
  for (int k = 0; k < rounds; k++) begin
    bit [31:0] received;
    bit [31:0] discards;
    bit [31:0] received_after;
    bit [31:0] discards_after;
    int delivered = up_rx_packets;
    bit got;
    int ticket;
    read_counter(CntFramesReceived, received);
    read_counter(CntRxDiscards, discards);
    packet = make_packet(32);
    up_rx_expect.push_back(packet);
    @(posedge clk);
    for (int c = 0; c <= rounds; c++) begin
      if (c == 0) push_packet_frame(0, packet, 0, 32, 1'b1, 1'b1);
      if (c == k) begin
        ticket = reg_issued++;
        reg_requests.push_back('{1'b1, RegCtrl, 32'h0, 4'hF, ticket});
      end
      @(posedge clk);
    end
    while (reg_done <= ticket) @(posedge clk);
    reg_results.delete(ticket);
    wait_state(LinkDown, 100, "disable");
    wait_cycles(link_latency + 60);
    read_counter(CntFramesReceived, received_after);
    read_counter(CntRxDiscards, discards_after);
    got = (up_rx_packets == delivered + 1);
    if (!got && up_rx_expect.size() > 0) void'(up_rx_expect.pop_back());
    check(
        got ? (received_after == received + 1 && discards_after == discards)
              : (received_after == received && discards_after == discards + 1),
        $sformatf(
        "round %0d: delivered %0d, FRAMES_RECEIVED up %0d, RX_DISCARDS up %0d",
        k,
        got,
        received_after - received,
        discards_after - discards
        ));
    if (got) delivered_rounds++;
    manual_handshake(600);
    state_expect(LinkUp, 1, "up again");
  end
  check(delivered_rounds > 0 && delivered_rounds < rounds, $sformatf(
        "%0d of %0d rounds delivered the frame", delivered_rounds, rounds));
endtask

// STALE WORDS AFTER A RESET
// A 64-cycle channel, with the peer's words written by the test. The phase
// number restarts at 1 after every reset, so words of the peer's first session
// echo the block's new phase as well.
localparam int StaleLatency = 64;
localparam int StaleSize = 700;  // buffer size in stale INITs, so that PEER shows them

// Least INIT_TIMER for the channel, 168 cycles
function automatic int init_timer_minimum();
  return 2 * StaleLatency + 40;
endfunction

// Phase 1 of the first session. The peer answers the block's first INIT once
// it has crossed the channel, and again every 300 cycles until the block's AFC
// comes back.
task automatic stale_first_session(int init_timer, output longint unsigned afc_cycle);
  int waited = 0;
  peer_auto = 1'b0;
  link_latency = StaleLatency;
  dut_reset();
  set_timers(.init_timer(init_timer));
  enable();
  wait_for(seen_inits, 1, 40, "first INIT");
  wait_cycles(link_latency);
  while (seen_afcs == 0 && waited < 4 * init_timer + 1000) begin
    if (waited % 300 == 0) push_word(make_init(BufWords, 1'b1, 1, 1), 1'b1);
    @(posedge clk);
    waited++;
  end
  check(seen_afcs == 1, "block not up in the first session");
  afc_cycle = dut_last_afc_cycle;
endtask

// The block is reset and enabled while the peer's words are in the channel.
task automatic stale_reset(int init_timer, int words, output longint unsigned first_init);
  dut_reset();
  set_timers(.init_timer(init_timer));
  enable();
  wait_for(seen_inits, 1, 40, "first INIT after the reset");
  first_init = dut_last_init_cycle;
  check(rx_queue.size() == words, $sformatf(
        "%0d of %0d stale words reached the block before its first INIT",
        words - rx_queue.size(),
        words
        ));
endtask

task automatic stale_expect_init(string what, int discards, int afcs, int peer_size);
  while (rx_queue.size() > 0) @(posedge clk);
  wait_cycles(40);
  state_expect(LinkInit, 0, what);
  check(seen_inits_heard == 0, $sformatf("%s made the peer heard", what));
  check(seen_afcs == 0, $sformatf("block went up on %s", what));
  check(up_rx_packets + up_rx_cut_packets == 0, $sformatf("%s delivered upstream", what));
  counter_expect(CntRxDiscards, discards, {"RX_DISCARDS after ", what});
  counter_expect(CntFramesReceived, 0, {"FRAMES_RECEIVED after ", what});
  counter_expect(CntAfcsReceived, afcs, {"AFCS_RECEIVED after ", what});
  reg_expect(RegPeer, peer_size, 32'hFFFF, {"PEER after ", what});
endtask

// The peer starts its new Init phase 1, and the block answers only what
// arrives from then on.
task automatic stale_new_phase(int limit, output bit up);
  longint unsigned arrival;
  int heard = seen_inits_heard;
  int afcs = seen_afcs;
  peer_phase = 0;
  peer_auto  = 1'b1;
  peer_start();
  arrival = cycle + link_latency;
  while (seen_inits_heard == heard && seen_afcs == afcs && cycle < arrival + limit) @(posedge clk);
  check(cycle >= arrival, $sformatf(
        "block answered %0d cycles before the new phase reached it", arrival - cycle));
  wait_state(LinkUp, limit, "bring-up in the new phase");
  state_expect(LinkUp, 0, "new phase");
  up = peer_state == PeerUp && errors == 0;
endtask

task automatic test_stale_words();
  tb_link_peer_packet old_packet = make_packet(40);
  longint unsigned afc_cycle;
  longint unsigned first_init;
  bit up;
  stale_first_session(1024, afc_cycle);

  // The peer's INIT timer runs out just before the block's AFC reaches it.
  // It then goes up and sends its AFC and frame 0.
  wait_until(afc_cycle + link_latency - 4);
  push_word(make_init(StaleSize, 1'b1, 1, 1), 1'b1);
  wait_until(afc_cycle + link_latency);
  push_word(make_afc(8'hFF, BufWords, 1), 1'b1);
  push_packet_frame(0, old_packet, 0, 40, 1'b1, 1'b1);

  stale_reset(1024, 9, first_init);
  stale_expect_init("stale INIT, AFC and frame", 1, 1, StaleSize);
  stale_new_phase(3000, up);
  if (!up) return;
  traffic(6, 6, 1, 600);
  finish_checks();
endtask

task automatic test_stale_init_alone();
  bit heard = plusarg_int("HEARD", 1) != 0;
  longint unsigned afc_cycle;
  longint unsigned first_init;
  bit up;
  stale_first_session(1024, afc_cycle);
  wait_until(afc_cycle + link_latency - 4);
  push_word(make_init(StaleSize, heard, 1, heard ? 1 : 0), 1'b1);
  stale_reset(1024, 1, first_init);
  stale_expect_init("stale INIT", 0, 0, StaleSize);
  stale_new_phase(3000, up);
  if (!up) return;
  traffic(6, 6, 1, 600);
  finish_checks();
endtask

// At the least INIT_TIMER the stale words end one cycle before the quiet time
// does, and the peer's new INIT arrives in the next cycle.
task automatic test_stale_min_timer();
  tb_link_peer_packet old_packet = make_packet(40);
  int timer = init_timer_minimum();
  longint unsigned afc_cycle;
  longint unsigned first_init;
  bit up;
  stale_first_session(timer, afc_cycle);
  dut_reset();
  set_timers(.init_timer(timer));
  enable();
  wait_for(seen_inits, 1, 40, "first INIT after the reset");
  first_init = dut_last_init_cycle;

  wait_until(first_init + timer - 9 - link_latency);
  push_word(make_init(BufWords, 1'b1, 1, 1), 1'b1);
  push_word(make_afc(8'hFF, BufWords, 1), 1'b1);
  push_packet_frame(0, old_packet, 0, 40, 1'b1, 1'b1);
  check(rx_queue[$].due == first_init + timer - 1, $sformatf(
        "last stale word due %0d cycles after the first INIT, expected %0d",
        rx_queue[$].due - first_init,
        timer - 1
        ));
  wait_until(first_init + timer - link_latency);
  stale_new_phase(3 * timer + 1000, up);
  check(up_rx_packets + up_rx_cut_packets == 0, "stale packet delivered upstream");
  counter_expect(CntRxDiscards, 1, "RX_DISCARDS for the stale frame");
  if (!up) return;
  traffic(6, 6, 1, 600);
  finish_checks();
endtask

// A stale flagged INIT swept across the end of the quiet time, at the least
// INIT_TIMER. The quiet time ends INIT_TIMER cycles after the PHY took the
// first INIT, which HOLD delays.
task automatic test_stale_quiet_edge();
  int hold = plusarg_int("HOLD", 0);
  int timer = init_timer_minimum();
  peer_auto = 1'b0;
  link_latency = StaleLatency;
  for (int offset = -4; offset <= 4; offset++) begin
    longint unsigned start;
    longint unsigned first_init;
    longint arrival;
    bit taken;
    string outcome;
    dut_reset();
    set_timers(.init_timer(timer));
    check_init_period = hold == 0;
    phy_tx_hold = hold > 0;
    enable();
    start = cycle;
    if (hold > 0) begin
      wait_cycles(hold);
      phy_tx_hold = 1'b0;
    end
    wait_for(seen_inits, 1, 40, "first INIT");
    first_init = dut_last_init_cycle;
    check(first_init >= start + hold, $sformatf(
          "first INIT left %0d cycles after enable with the PHY held for %0d", first_init - start, hold
          ));

    arrival = longint'(first_init) + timer + offset;
    wait_until(arrival - int'(link_latency));
    push_word(make_init(BufWords, 1'b1, 1, 1), 1'b1);
    check(rx_queue[$].due == arrival, "stale INIT placed wrong");
    wait_cycles(link_latency + 60);
    taken = seen_afcs > 0;
    outcome = taken ? "taken" : "ignored";
    note($sformatf("stale INIT %0d cycles from the end of the quiet time %s", offset, outcome));
    check(taken == (offset >= 0), $sformatf(
          "INIT %0d cycles from the end of the quiet time %s", offset, outcome));
    state_expect(taken ? LinkUp : LinkInit, 0, $sformatf("offset %0d", offset));
    check(seen_inits_heard == 0, $sformatf("offset %0d: INIT with the heard flag sent", offset));
  end
endtask

// ENGINE RUN SIGNAL
// The engine is reset after the given beat of a packet to the block.
task automatic test_run_tx_cut();
  int beats = plusarg_int("BEATS", 20);
  int payload = 64;
  int frames;
  start_link(.max_payload(payload));
  traffic(4, 4, 1, 300);
  drain();
  reg_write(RegIntCause, 32'hFF);
  frames = seen_new_frames;

  engine_cut_beat = beats;
  dut_send(1000);
  dut_send(300);
  wait_for(engine_resets, 1, 2000, "engine reset");
  drain();
  wait_cycles(100);
  check(seen_new_frames == frames + 8 * beats / payload + 5, $sformatf(
        "%0d frames after the engine reset, expected %0d closed and 5 of the next packet",
        seen_new_frames - frames,
        8 * beats / payload
        ));
  counter_expect(CntTxDiscards, 1, "TX_DISCARDS");
  cause_expect(8'h80, "packet ended");
  state_expect(LinkUp, 0, "after the engine reset");
  traffic(4, 4, 1, 300);
  finish_checks();
endtask

// The engine is reset in the middle of a packet from the block, and again with
// the first beat of the next one offered and not taken.
task automatic test_run_rx_cut();
  int taken = plusarg_int("BEATS", 5);
  int whole;
  start_link();
  traffic(4, 4, 1, 300);
  drain();
  reg_write(RegIntCause, 32'hFF);
  whole = up_rx_packets;

  up_rx_beat_budget = taken;
  peer_queue_packet(2000);
  peer_queue_packet(700);
  for (int i = 0; i < 1000 && !(up_rx_beat_budget == 0 && up_rx_valid); i++) @(posedge clk);
  check(up_rx_beat_budget == 0 && up_rx_valid, "next beat not offered");
  wait_cycles(10);
  engine_reset();
  check(up_rx_ended_packets == 1, "no packet open at the engine reset");
  up_rx_beat_budget = -1;
  drain();
  wait_cycles(100);
  check(up_rx_packets == whole + 1 && up_rx_cut_packets == 0, $sformatf(
        "%0d whole and %0d cut packets after the engine reset, expected 1 and 0",
        up_rx_packets - whole,
        up_rx_cut_packets
        ));
  counter_expect(CntRxDiscards, 1, "RX_DISCARDS");
  cause_expect(8'h80, "rest of the packet discarded");
  state_expect(LinkUp, 0, "after the engine reset");

  up_rx_hold = 1'b1;
  peer_queue_packet(500);
  for (int i = 0; i < 1000 && !up_rx_valid; i++) @(posedge clk);
  check(up_rx_valid, "first beat not offered");
  wait_cycles(10);
  engine_reset();
  up_rx_hold = 1'b0;
  drain();
  wait_cycles(100);
  check(up_rx_packets == whole + 2 && up_rx_ended_packets == 1, $sformatf(
        "packet offered at the engine reset: %0d whole, %0d ended",
        up_rx_packets - whole - 1,
        up_rx_ended_packets - 1
        ));
  counter_expect(CntRxDiscards, 1, "RX_DISCARDS after a packet not yet taken");
  traffic(4, 4, 1, 300);
  finish_checks();
endtask

// A frame with the first flag reaches delivery while a packet is open there.
task automatic test_run_rx_first_open();
  tb_link_peer_packet open_packet;
  tb_link_peer_packet next_packet;
  manual_up(600);
  reg_write(RegIntCause, 32'hFF);

  open_packet = make_packet(400);
  next_packet = make_packet(100);
  up_rx_expect.push_back(open_packet);
  up_rx_expect.push_back(next_packet);
  up_rx_cuts_allowed = 1;
  push_packet_frame(0, open_packet, 0, 256, 1'b1, 1'b0);
  push_packet_frame(1, next_packet, 0, 100, 1'b1, 1'b1);
  wait_cycles(link_latency + 300);
  check(up_rx_cut_packets == 1 && last_cut_bytes == 256 && up_rx_packets == 1
          && up_rx_expect.size() == 0, $sformatf(
        "%0d cut packets (last after %0d bytes) and %0d whole, %0d still expected",
        up_rx_cut_packets,
        last_cut_bytes,
        up_rx_packets,
        up_rx_expect.size()
        ));
  counter_expect(CntRxDiscards, 1, "RX_DISCARDS");
  counter_expect(CntFramesReceived, 2, "FRAMES_RECEIVED");
  cause_expect(8'h80, "packet cut by a first frame");

  // Two frames open the packet, and the next packet's frame is committed
  // while the upper side holds them all.
  up_rx_hold = 1'b1;
  open_packet = make_packet(600);
  next_packet = make_packet(60);
  up_rx_expect.push_back(open_packet);
  up_rx_expect.push_back(next_packet);
  up_rx_cuts_allowed = 1;
  push_packet_frame(2, open_packet, 0, 256, 1'b1, 1'b0);
  push_packet_frame(3, open_packet, 256, 256, 1'b0, 1'b0);
  push_packet_frame(4, next_packet, 0, 60, 1'b1, 1'b1);
  wait_cycles(link_latency + 200);
  counter_expect(CntFramesReceived, 5, "FRAMES_RECEIVED with the upper side held");
  up_rx_hold = 1'b0;
  wait_cycles(300);
  check(up_rx_cut_packets == 2 && last_cut_bytes == 512 && up_rx_packets == 2
          && up_rx_expect.size() == 0, $sformatf(
        "%0d cut packets (last after %0d bytes) and %0d whole, %0d still expected",
        up_rx_cut_packets,
        last_cut_bytes,
        up_rx_packets,
        up_rx_expect.size()
        ));
  counter_expect(CntRxDiscards, 2, "RX_DISCARDS");

  // Charges 32, 13, 32, 32 and 8 words
  reg_expect(RegCredit, (BufWords + 117) << 16, 32'hFFFF_0000, "CREDIT limit advertised");
  check(dut_last_limit == BufWords + 117, $sformatf(
        "last AFC limit %0d, expected %0d", dut_last_limit, BufWords + 117));
  state_expect(LinkUp, 0, "after the cut packets");
endtask

// The block is reset in mid-packet both ways. In the first cycle after the
// reset the engine offers a new packet and reads a register.
task automatic test_run_reset_first_cycle();
  bit [31:0] value;
  bit run_in_reset;
  bit run_first;
  bit ready_first;
  bit valid_first;
  bit offered_first;
  int whole;
  start_link();
  dut_send(8000);
  dut_send(200);
  peer_queue_packet(8000);
  for (int i = 0; i < 5000 && !(up_tx_offset > 800 && up_rx_current.size() > 800); i++)
    @(posedge clk);
  check(up_tx_offset > 800 && up_rx_current.size() > 800, "no packet open both ways");
  allow_loss = 1'b1;

  fork
    dut_reset();
    begin
      @(posedge clk);
      @(negedge clk);
      run_in_reset = up_run;
    end
  join
  fork
    reg_read_now(RegStatus, value);
    begin
      @(posedge clk);
      @(negedge clk);
      run_first   = up_run;
      ready_first = up_tx_ready;
      valid_first = up_rx_valid;
      offered_first = up_tx_valid;
    end
  join
  check(!run_in_reset, "up_run_o high in reset");
  check(run_first, "up_run_o low in the first cycle after reset");
  check(!ready_first, "upper transmit ready in the first cycle after reset");
  check(!valid_first, "upper receive valid in the first cycle after reset");
  check(value[1:0] == LinkDown, $sformatf("STATUS in the first cycle after reset 0x%08x", value));
  check(offered_first && up_tx_offset == 0 && up_tx_queue.size() == 1,
        "the engine offered no new packet in the first cycle after reset");

  set_timers();
  enable();
  wait_state(LinkUp, 5000, "bring-up after the reset");
  wait_cycles(200);
  allow_loss = 1'b0;
  whole = up_rx_packets;
  traffic(8, 8, 1, 2000);
  drain();
  check(up_rx_packets == whole + 8, $sformatf("%0d of 8 packets whole upstream", up_rx_packets - whole));
  state_expect(LinkUp, 0, "after the reset");
  counter_expect(CntProtocolErrors, 0, "PROTOCOL_ERRORS");
  check_tx_counters();
endtask
