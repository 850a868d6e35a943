package tb_link_model_pkg;
  import tb_link_pkg::*;

  // CHECK LOG
  class tb_link_log;
    static int unsigned errors;
    static int unsigned checks;
    static bit verbose;

    static function void error(string text);
      errors++;
      $display("[%0t] ERROR %s", $time, text);
    endfunction

    static function void check(bit ok, string text);
      checks++;
      if (!ok) error(text);
    endfunction

    static function void info(string text);
      $display("[%0t] %s", $time, text);
    endfunction

    static function void note(string text);
      if (verbose) $display("[%0t] %s", $time, text);
    endfunction
  endclass

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    bit          last;
    bit          frame_end;  // last beat of its frame
    int unsigned charge;     // frame charge, on the last beat
  } tb_beat_t;

  typedef struct {
    byte unsigned bytes[$];
    bit           first;
    bit           last;
  } tb_frame_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned value;
  } tb_history_t;

  // Counter slots, in register order
  typedef enum int unsigned {
    ModelFramesSent,
    ModelFramesReplayed,
    ModelReplays,
    ModelFramesReceived,
    ModelCrcErrors,
    ModelFrameErrors,
    ModelSeqErrors,
    ModelDuplicates,
    ModelCtrlErrors,
    ModelNacsSent,
    ModelNacsReceived,
    ModelAfcsSent,
    ModelAfcsReceived,
    ModelProtocolErrors,
    ModelTxDiscards,
    ModelRxDiscards
  } tb_counter_e;

  localparam int unsigned NumCounters = 16;

  function automatic int unsigned keep_bytes(logic [7:0] keep);
    for (int i = 7; i >= 0; i--) if (keep[i]) return i + 1;
    return 8;
  endfunction

  function automatic logic [7:0] keep_of(int unsigned bytes);
    return bytes >= 8 ? 8'hFF : 8'((1 << bytes) - 1);
  endfunction

  // Distance b - a on the 16-bit credit circle
  function automatic int unsigned credit_distance(longint unsigned a, longint unsigned b);
    logic [15:0] diff = 16'(b) - 16'(a);
    return int'(diff);
  endfunction

  // REFERENCE MODEL OF ONE LINK END
  class tb_link_model;
    string name;
    int unsigned buf_words = 512;
    int unsigned max_payload = 256;
    int unsigned lag = 16;  // cycles the design may take to act on a word at its port
    longint unsigned cycle;
    bit enabled = 1'b1;  // cleared once the session can no longer be followed word by word

    typedef enum int unsigned {
      StateDown,
      StateInit,
      StateUp
    } state_e;
    state_e state;
    longint unsigned counters[NumCounters];
    int unsigned start_symbol_frames;  // frames whose start word had the symbol error flag
    int unsigned peer_buf_words;

    // Receive side
    bit in_frame;
    logic [63:0] frame_start;
    logic [63:0] frame_payload[$];
    bit frame_symbol;
    bit frame_start_symbol;
    bit in_run;
    logic [7:0] expected;
    bit nac_outstanding;
    longint unsigned nac_cleared_cycle;
    tb_history_t expected_history[$];
    bit rx_in_packet;
    tb_beat_t rx_expect[$];
    longint unsigned committed_charge;
    longint unsigned left_charge;
    tb_history_t left_history[$];
    longint unsigned last_limit_sent;
    bit limit_sent_valid;
    longint unsigned frames_committed_total;
    longint unsigned beats_delivered;

    // Transmit side
    tb_frame_t tx_expect[$];
    byte unsigned build_bytes[$];
    bit build_first = 1'b1;
    bit tx_in_frame;
    tb_phy_word_t tx_frame[$];
    longint unsigned tx_start_offer_cycle;
    longint unsigned tx_start_taken_cycle;  // earliest cycle the sender may have chosen the frame
    longint unsigned tx_handshakes[$];  // PHY handshake cycles of the last words
    tb_phy_word_t sent_words[256][$];
    int unsigned sent_charge[256];
    longint unsigned freed_cycle[256];
    logic [7:0] next_new;
    logic [7:0] oldest;
    logic [15:0] peer_limit;
    bit peer_limit_valid;
    longint unsigned charge_sent;
    bit replay_active;
    bit init_sent;
    int unsigned nacs_accepted;

    // Init phases
    logic [7:0] phase;  // 0 after reset, stepped at every Init entry
    bit peer_heard;
    logic [7:0] peer_phase;
    tb_history_t peer_phase_history[$];

    // Replay start measurement
    bit nac_wait;
    longint unsigned nac_cycle;
    int unsigned replay_latency_max;
    int unsigned replay_latency_count;
    int unsigned nacs_in_long_frames;  // NACs that arrived while a 256-byte frame was being sent

    function new(string name);
      this.name = name;
      state = StateDown;
      phase = '0;
    endfunction

    // SESSION
    function void start_init();
      state = StateInit;
      in_frame = 1'b0;
      in_run = 1'b0;
      expected = '0;
      nac_outstanding = 1'b0;
      expected_history = '{'{cycle: cycle, value: 0}};
      rx_in_packet = 1'b0;
      committed_charge = 0;
      left_charge = 0;
      left_history = '{'{cycle: 0, value: 0}};
      limit_sent_valid = 1'b0;
      tx_in_frame = 1'b0;
      next_new = '0;
      oldest = '0;
      peer_limit_valid = 1'b0;
      charge_sent = 0;
      replay_active = 1'b0;
      init_sent = 1'b0;
      nac_wait = 1'b0;
      phase++;
      peer_heard = 1'b0;
      peer_phase_history = {};
    endfunction

    function bit link_up();
      return state == StateUp;
    endfunction

    function void count(tb_counter_e counter);
      counters[counter]++;
    endfunction

    function void push_history(ref tb_history_t history[$], input longint unsigned value);
      history.push_back('{cycle: cycle, value: value});
      while (history.size() > 64) void'(history.pop_front());
    endfunction

    // Latest value whose cycle is at or before the given one
    function longint unsigned value_at(ref tb_history_t history[$], input longint unsigned at);
      longint unsigned value = history[0].value;
      foreach (history[i]) if (history[i].cycle <= at) value = history[i].value;
      return value;
    endfunction

    function string history_text(ref tb_history_t history[$]);
      string text = "";
      for (int i = history.size() > 4 ? history.size() - 4 : 0; i < history.size(); i++)
      text = {text, $sformatf(" %0d from cycle %0d", history[i].value, history[i].cycle)};
      return {"last values", text};
    endfunction

    // Did the value hold at any cycle of the window
    function bit held_within(ref tb_history_t history[$], input longint unsigned value,
                             input longint unsigned from);
      for (int i = history.size() - 1; i >= 0; i--) begin
        if (history[i].value == value) return 1'b1;
        if (history[i].cycle <= from) return 1'b0;
      end
      return 1'b0;
    endfunction

    // RECEIVE
    function void rx_word(logic ctrl, logic err, logic [63:0] data);
      tb_word_kind_e kind = word_kind(ctrl, data);
      if (!enabled) return;
      if (state == StateDown) return;

      if (in_frame) begin
        if (kind == KindPayload) begin
          frame_payload.push_back(data);
          frame_symbol |= err;
          return;
        end
        if (kind == KindEnd) begin
          frame_symbol |= err;
          in_frame = 1'b0;
          close_frame(data);
          return;
        end
        in_frame = 1'b0;
        frame_error(!frame_symbol, 1'b1, "control word inside the frame");
        tb_link_log::note($sformatf(
                          "%s: %s word with CRC-16 %s and error %0d ends a frame at cycle %0d",
                          name,
                          kind_name(
                              kind
                          ),
                          data[15:0] == crc16_of(
                              data
                          ) ? "good" : "bad",
                          err,
                          cycle
                          ));
      end

      if (kind == KindPayload || kind == KindEnd) begin
        if (!in_run && state == StateUp) frame_error(1'b1, 1'b0, "stray payload or end words");
        in_run = 1'b1;
        return;
      end
      in_run = 1'b0;

      if (kind == KindStart) begin
        in_frame = 1'b1;
        frame_start = data;
        frame_payload = {};
        frame_symbol = err;
        frame_start_symbol = err;
        return;
      end

      if (err || kind == KindUnknown || data[15:0] != crc16_of(data)) begin
        count(ModelCtrlErrors);
        return;
      end
      case (kind)
        KindAfc: rx_afc(data[55:48], data[47:32], data[23:16]);
        KindNac: rx_nac(data[55:48]);
        default: rx_init(data[55:40], data[39], data[31:24], data[23:16]);
      endcase
    endfunction

    // A start word with the symbol error flag may be taken as a bad control
    // word followed by a stray run, so such frames are kept apart and the
    // counter check accepts either reading.
    function void frame_error(bit framing, bit whole_frame, string why);
      if (state != StateUp) begin
        count(ModelRxDiscards);
        return;
      end
      tb_link_log::note($sformatf("%s: frame in error, %s", name, why));
      if (whole_frame && frame_start_symbol) start_symbol_frames++;
      else if (framing) count(ModelFrameErrors);
      else count(ModelCrcErrors);
      nac_outstanding = 1'b1;
    endfunction

    function void close_frame(logic [63:0] end_data);
      int unsigned bytes = int'(frame_start[47:40]) + 1;
      int unsigned words = (bytes + 7) / 8;
      logic [7:0] seq = frame_start[55:48];
      bit crc_good = crc32_of_frame(frame_start, frame_payload) == end_data[31:0];
      int unsigned behind = seq_distance(seq, expected);

      if (state != StateUp) begin
        count(ModelRxDiscards);
      end else if (frame_symbol || !crc_good) begin
        frame_error(1'b0, 1'b1, "CRC or symbol error");
      end else if (frame_payload.size() != words) begin
        frame_error(1'b1, 1'b1, "wrong length");
      end else if (seq == expected) begin
        commit(bytes, frame_start[39], frame_start[38]);
      end else if (behind >= 1 && behind <= 64) begin
        count(ModelDuplicates);
      end else begin
        count(ModelSeqErrors);
        nac_outstanding = 1'b1;
      end
    endfunction

    function void commit(int unsigned bytes, bit first, bit last);
      int unsigned charge = frame_charge(bytes);
      count(ModelFramesReceived);
      frames_committed_total++;
      expected++;
      push_history(expected_history, expected);
      if (nac_outstanding) nac_cleared_cycle = cycle;
      nac_outstanding = 1'b0;
      committed_charge += charge;

      if (!rx_in_packet && !first) begin
        count(ModelRxDiscards);
        left_charge += charge;
        push_history(left_history, left_charge);
        return;
      end
      tb_link_log::check(!(rx_in_packet && first), $sformatf(
                         "%s: frame %0d opens a packet inside another", name, expected - 8'd1));
      for (int i = 0; i < bytes; i += 8) begin
        tb_beat_t beat;
        int unsigned count_here = bytes - i >= 8 ? 8 : bytes - i;
        beat.data = frame_payload[i/8];
        beat.frame_end = i + 8 >= bytes;
        beat.last = beat.frame_end && last;
        beat.keep = beat.last ? keep_of(count_here) : 8'hFF;
        beat.charge = charge;
        rx_expect.push_back(beat);
      end
      rx_in_packet = !last;
    endfunction

    // Upper receive beat from the design, checked against committed frames
    function void up_rx_beat(logic [63:0] data, logic [7:0] keep, logic last);
      tb_beat_t beat;
      bit match = 1'b1;
      if (!enabled) return;
      if (rx_expect.size() == 0) begin
        tb_link_log::error(
            $sformatf("%s: upper receive beat 0x%016x with no committed frame behind it", name, data
            ));
        return;
      end
      beat = rx_expect.pop_front();
      for (int b = 0; b < 8; b++)
      if (beat.keep[b] && data[8*b+:8] != beat.data[8*b+:8]) match = 1'b0;
      tb_link_log::check(match && keep == beat.keep && last == beat.last, $sformatf(
                         "%s: upper receive beat %0d data 0x%016x keep 0x%02x last %0d, expected 0x%016x 0x%02x %0d",
                         name,
                         beats_delivered,
                         data,
                         keep,
                         last,
                         beat.data,
                         beat.keep,
                         beat.last
                         ));
      beats_delivered++;
      if (beat.frame_end) begin
        left_charge += beat.charge;
        push_history(left_history, left_charge);
      end
    endfunction

    // Good control words received
    function void rx_afc(logic [7:0] ack, logic [15:0] limit, logic [7:0] echo);
      int unsigned span = seq_distance(oldest - 8'd1, next_new - 8'd1);
      int unsigned reach = seq_distance(oldest - 8'd1, ack);
      count(ModelAfcsReceived);
      if (echo != phase) begin
        tb_link_log::note($sformatf(
                          "%s: AFC echoing phase %0d ignored in phase %0d", name, echo, phase));
        return;
      end
      if (state == StateInit) begin
        peer_limit = limit;
        peer_limit_valid = 1'b1;
        return;
      end
      if (reach > span) begin
        tb_link_log::error($sformatf(
                           "%s: AFC %0d outside the window %0d to %0d, a protocol error",
                           name,
                           ack,
                           oldest - 8'd1,
                           next_new - 8'd1
                           ));
        return;
      end
      if (peer_limit_valid && credit_distance(peer_limit, limit) >= 32768) begin
        tb_link_log::error($sformatf(
                           "%s: credit limit moved back from %0d to %0d", name, peer_limit, limit));
        return;
      end
      peer_limit = limit;
      peer_limit_valid = 1'b1;
      while (oldest != ack + 8'd1) begin
        freed_cycle[oldest] = cycle;
        oldest++;
      end
      if (oldest == next_new) begin
        nac_wait = 1'b0;
        replay_active = 1'b0;
      end
    endfunction

    function void rx_nac(logic [7:0] number);
      if (state != StateUp) return;
      count(ModelNacsReceived);
      if (seq_distance(oldest, number) > seq_distance(oldest, next_new)) begin
        tb_link_log::error($sformatf(
                           "%s: NAC %0d outside the window %0d to %0d, a protocol error",
                           name,
                           number,
                           oldest,
                           next_new
                           ));
        return;
      end
      if (number == next_new) return;
      nacs_accepted++;
      if (!nac_wait) begin
        nac_wait  = 1'b1;
        nac_cycle = cycle;
        if (tx_in_frame && tx_frame.size() > 0 && tx_frame[0].data[47:40] == 8'd255)
          nacs_in_long_frames++;
      end
    endfunction

    // The peer counts as heard only once our first INIT of the phase has left.
    function void rx_init(logic [15:0] words, bit heard, logic [7:0] their_phase, logic [7:0] echo);
      peer_buf_words = words;
      if (state == StateUp && (!heard || their_phase != peer_phase)) begin
        tb_link_log::error($sformatf(
                           "%s: INIT in Up with heard flag %0d and phase %0d (kept %0d), the peer restarted",
                           name,
                           heard,
                           their_phase,
                           peer_phase
                           ));
      end
      if (state != StateInit || !init_sent) return;
      if (!peer_heard || their_phase != peer_phase) begin
        peer_heard = 1'b1;
        peer_phase = their_phase;
        push_history(peer_phase_history, 64'(their_phase));
      end
    endfunction

    // TRANSMIT
    function void up_tx_beat(logic [63:0] data, logic [7:0] keep, logic last);
      int unsigned bytes = last ? keep_bytes(keep) : 8;
      if (!enabled) return;
      for (int b = 0; b < bytes; b++) build_bytes.push_back(data[8*b+:8]);
      if (last || build_bytes.size() >= max_payload) begin
        tx_expect.push_back('{bytes: build_bytes, first: build_first, last: last});
        build_bytes = {};
        build_first = last;
      end
    endfunction

    // First cycle a word is offered on the PHY transmit port
    // A word is taken for sending while at most four words wait ahead of it,
    // so it was taken no earlier than the handshake of the fifth word before
    // it. Its values may be that old, however long the PHY held ready low.
    function longint unsigned taken_from();
      longint unsigned from = cycle;
      if (tx_handshakes.size() >= 5) from = tx_handshakes[tx_handshakes.size()-5];
      else if (tx_handshakes.size() > 0) from = tx_handshakes[0];
      return from > lag ? from - lag : 0;
    endfunction

    function void tx_offer(logic ctrl, logic [63:0] data);
      tb_word_kind_e kind = word_kind(ctrl, data);
      if (!enabled) return;
      if (tx_in_frame) return;
      case (kind)
        KindStart: begin
          tx_start_offer_cycle = cycle;
          tx_start_taken_cycle = taken_from();
          if (nac_wait && data[55:48] != next_new) begin
            int unsigned latency = int'(cycle - nac_cycle);
            if (latency > replay_latency_max) replay_latency_max = latency;
            replay_latency_count++;
            nac_wait = 1'b0;
          end
        end
        KindAfc:  check_afc_offer(data);
        KindNac:  check_nac_offer(data);
        KindInit: check_init_offer(data);
        default:  ;
      endcase
    endfunction

    function void check_afc_offer(logic [63:0] data);
      logic [7:0] ack = data[55:48];
      logic [7:0] next = ack + 8'd1;
      longint unsigned limit = data[47:32];
      longint unsigned low = buf_words + value_at(left_history, taken_from());
      longint unsigned high = buf_words + committed_charge;
      tb_link_log::check(data[15:0] == crc16_of(data), $sformatf(
                         "%s: AFC sent with a bad CRC-16", name));
      tb_link_log::check(data[31:24] == '0, $sformatf("%s: AFC reserved bits set", name));
      tb_link_log::check(
          held_within(peer_phase_history, 64'(data[23:16]), taken_from()), $sformatf(
          "%s: AFC echoes phase %0d, peer phase heard %0d", name, data[23:16], peer_phase));
      tb_link_log::check(held_within(expected_history, 64'(next), taken_from()), $sformatf(
                         "%s: AFC acknowledges %0d while the expected number is %0d (%s)",
                         name,
                         ack,
                         expected,
                         history_text(
                             expected_history
                         )
                         ));
      tb_link_log::check(
          credit_distance(low, limit) <= credit_distance(low, high), $sformatf(
          "%s: AFC limit %0d outside %0d to %0d", name, limit, low & 16'hFFFF, high & 16'hFFFF));
      if (limit_sent_valid)
        tb_link_log::check(credit_distance(last_limit_sent, limit) < 32768, $sformatf(
                           "%s: advertised limit fell from %0d to %0d", name, last_limit_sent, limit
                           ));
      last_limit_sent  = limit;
      limit_sent_valid = 1'b1;
    endfunction

    function void check_nac_offer(logic [63:0] data);
      logic [7:0] number = data[55:48];
      tb_link_log::check(state == StateUp, $sformatf("%s: NAC sent outside Up", name));
      tb_link_log::check(data[15:0] == crc16_of(data), $sformatf(
                         "%s: NAC sent with a bad CRC-16", name));
      tb_link_log::check(
          held_within(expected_history, 64'(number), taken_from()), $sformatf(
          "%s: NAC names %0d while the expected number is %0d", name, number, expected));
      tb_link_log::check(nac_outstanding || nac_cleared_cycle >= taken_from(), $sformatf(
                         "%s: NAC sent with no frame in error", name));
    endfunction

    function void check_init_offer(logic [63:0] data);
      tb_link_log::check(state == StateInit, $sformatf("%s: INIT sent outside Init", name));
      tb_link_log::check(data[15:0] == crc16_of(data), $sformatf(
                         "%s: INIT sent with a bad CRC-16", name));
      tb_link_log::check(data[55:40] == 16'(buf_words), $sformatf(
                         "%s: INIT carries %0d words", name, data[55:40]));
      tb_link_log::check(data[38:32] == '0, $sformatf("%s: INIT reserved bits set", name));
      tb_link_log::check(data[31:24] == phase, $sformatf(
                         "%s: INIT carries phase %0d in phase %0d", name, data[31:24], phase));
      if (!init_sent)
        tb_link_log::check(!data[39], $sformatf("%s: first INIT of Init has the heard flag", name));
      if (!data[39])
        tb_link_log::check(data[23:16] == '0, $sformatf(
                           "%s: INIT without the heard flag echoes phase %0d", name, data[23:16]));
      else
        tb_link_log::check(
            held_within(peer_phase_history, 64'(data[23:16]), taken_from()), $sformatf(
            "%s: INIT echoes phase %0d, peer phase heard %0d", name, data[23:16], peer_phase));
    endfunction

    // Word taken by the PHY
    function void tx_word(logic ctrl, logic [63:0] data);
      tb_word_kind_e kind = word_kind(ctrl, data);
      if (!enabled) return;
      tx_handshakes.push_back(cycle);
      if (tx_handshakes.size() > 5) void'(tx_handshakes.pop_front());
      if (tx_in_frame) begin
        tx_frame.push_back('{ctrl: ctrl, err: 1'b0, data: data});
        if (kind == KindEnd) begin
          tx_in_frame = 1'b0;
          tx_frame_done();
        end else if (kind != KindPayload || tx_frame.size() > 34) begin
          tb_link_log::error($sformatf(
                             "%s: %s word inside a frame on PHY transmit", name, kind_name(kind)));
          tx_in_frame = 1'b0;
        end
        return;
      end
      case (kind)
        KindStart: begin
          tx_in_frame = 1'b1;
          tx_frame = '{'{ctrl: ctrl, err: 1'b0, data: data}};
        end
        KindAfc: begin
          count(ModelAfcsSent);
          if (state == StateInit) state = StateUp;
        end
        KindNac: count(ModelNacsSent);
        KindInit: init_sent = 1'b1;
        default:
        tb_link_log::error($sformatf(
                           "%s: %s word between frames on PHY transmit", name, kind_name(kind)));
      endcase
    endfunction

    function bit same_words(tb_phy_word_t a[$], tb_phy_word_t b[$]);
      if (a.size() != b.size()) return 1'b0;
      foreach (a[i]) if (a[i] != b[i]) return 1'b0;
      return 1'b1;
    endfunction

    function void tx_frame_done();
      logic [63:0] start = tx_frame[0].data;
      logic [7:0] seq = start[55:48];
      int unsigned bytes = int'(start[47:40]) + 1;
      logic [63:0] payload[$];
      for (int i = 1; i < tx_frame.size() - 1; i++) payload.push_back(tx_frame[i].data);

      tb_link_log::check(payload.size() == (bytes + 7) / 8, $sformatf(
                         "%s: frame %0d sent with %0d payload words for %0d bytes",
                         name,
                         seq,
                         payload.size(),
                         bytes
                         ));
      tb_link_log::check(crc32_of_frame(start, payload) == tx_frame[$].data[31:0], $sformatf(
                         "%s: frame %0d sent with a bad CRC-32", name, seq));
      tb_link_log::check(state == StateUp && peer_limit_valid, $sformatf(
                         "%s: frame %0d sent before an AFC of the session", name, seq));

      if (seq == next_new) begin
        tb_frame_t   frame;
        int unsigned charge = frame_charge(bytes);
        tb_link_log::check(!replay_active, $sformatf(
                           "%s: new frame %0d sent during a replay", name, seq));
        tb_link_log::check(credit_distance(charge_sent, peer_limit) >= charge, $sformatf(
                           "%s: frame %0d of charge %0d sent with %0d credit left",
                           name,
                           seq,
                           charge,
                           credit_distance(
                               charge_sent, peer_limit
                           )
                           ));
        tb_link_log::check(seq_distance(oldest, next_new) < 64, $sformatf(
                           "%s: frame %0d sent with 64 unacknowledged", name, seq));
        if (tx_expect.size() == 0) begin
          tb_link_log::error($sformatf("%s: frame %0d sent with no data taken for it", name, seq));
        end else begin
          bit same;
          frame = tx_expect.pop_front();
          same = frame.bytes.size() == bytes && frame.first == start[39] && frame.last == start[38];
          for (int b = 0; same && b < bytes; b++)
          if (payload[b/8][8*(b%8)+:8] != frame.bytes[b]) same = 1'b0;
          for (int b = bytes; same && b < payload.size() * 8; b++)
          if (payload[b/8][8*(b%8)+:8] != 8'h00) same = 1'b0;
          tb_link_log::check(same, $sformatf(
                             "%s: frame %0d carries %0d bytes first %0d last %0d, expected %0d bytes %0d %0d",
                             name,
                             seq,
                             bytes,
                             start[39],
                             start[38],
                             frame.bytes.size(),
                             frame.first,
                             frame.last
                             ));
        end
        sent_words[seq]  = tx_frame;
        sent_charge[seq] = charge;
        freed_cycle[seq] = '1;
        charge_sent += charge;
        next_new++;
        count(ModelFramesSent);
      end else begin
        bit in_window = seq_distance(oldest, seq) < seq_distance(oldest, next_new);
        bit just_freed = freed_cycle[seq] != '1 && tx_start_taken_cycle <= freed_cycle[seq] + lag;
        tb_link_log::check(in_window || just_freed, $sformatf(
                           "%s: frame %0d sent that is neither new (%0d) nor unacknowledged (from %0d)",
                           name,
                           seq,
                           next_new,
                           oldest
                           ));
        tb_link_log::check(same_words(tx_frame, sent_words[seq]), $sformatf(
                           "%s: replay of frame %0d differs from the original", name, seq));
        count(ModelFramesReplayed);
        replay_active = seq != next_new - 8'd1 && oldest != next_new;
      end
    endfunction

    // REGISTER VIEW AT REST
    function logic [31:0] status_at_rest();
      return 32'(state == StateUp ? 2 : state == StateInit ? 1 : 0);
    endfunction

    function logic [31:0] credit_at_rest();
      logic [15:0] left = 16'(peer_limit) - 16'(charge_sent);
      logic [15:0] limit = 16'(buf_words + left_charge);
      return {limit, left};
    endfunction

    function logic [31:0] seq_at_rest();
      return {8'h00, expected, oldest, next_new};
    endfunction

    function bit idle();
      return !in_frame && rx_expect.size() == 0 && oldest == next_new && tx_expect.size() == 0 && !tx_in_frame;
    endfunction
  endclass

endpackage
