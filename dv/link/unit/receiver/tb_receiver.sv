// Unit testbench of the link receive path: receiver, receive buffer and delivery.
module tb_receiver;

  import mo_link_pkg::*;

`ifdef LINK_SMALL
  localparam mo_link_cfg_t Cfg = MoLinkSmallCfg;
`elsif LINK_ODD_BUFFER
  // A buffer size that is not a power of two, so that the buffer wraps by its size
  localparam mo_link_cfg_t Cfg = '{BufWords: 384, TableDepth: 64, RxFrames: 48};
`else
  localparam mo_link_cfg_t Cfg = MoLinkDefaultCfg;
`endif
  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);
  localparam int unsigned TailWidth = $clog2(Cfg.RxFrames + 1);
  localparam int LatencyBound = 8;
  localparam int IdleBound = 20000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  link_state_e                     state;
  logic                            session;
  logic                            flush;
  logic         [   WordWidth-1:0] phy_data;
  logic                            phy_ctrl;
  logic                            phy_err;
  logic                            phy_valid;
  logic                            buf_wr;
  logic         [BufAddrWidth-1:0] buf_wr_addr;
  logic         [   WordWidth-1:0] buf_wr_data;
  logic                            buf_rd;
  logic         [BufAddrWidth-1:0] buf_rd_addr;
  logic         [   WordWidth-1:0] buf_rd_data;
  logic                            commit_valid;
  bytes_t                          commit_bytes;
  logic                            commit_first;
  logic                            commit_last;
  logic         [   TailWidth-1:0] tail_frames;
  logic                            free_valid;
  credit_t                         free_charge;
  rx_ctrl_t                        rx_ctrl;
  logic                            frame_bad;
  logic                            duplicate;
  seq_t                            expected_seq;
  link_events_t                    receiver_events;
  link_events_t                    deliver_events;
  credit_t                         credit_limit;
  logic                            credit_rise;
  logic         [   WordWidth-1:0] up_data;
  logic         [   KeepWidth-1:0] up_keep;
  logic                            up_last;
  logic                            up_valid;
  logic                            up_ready;
  logic                            up_run = 1'b1;  // upper side out of reset

  mo_link_receiver #(
      .Cfg(Cfg)
  ) u_receiver (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .state_i       (state),
      .session_i     (session),
      .flush_i       (flush),
      .phy_data_i    (phy_data),
      .phy_ctrl_i    (phy_ctrl),
      .phy_err_i     (phy_err),
      .phy_valid_i   (phy_valid),
      .buf_wr_o      (buf_wr),
      .buf_wr_addr_o (buf_wr_addr),
      .buf_wr_data_o (buf_wr_data),
      .commit_valid_o(commit_valid),
      .commit_bytes_o(commit_bytes),
      .commit_first_o(commit_first),
      .commit_last_o (commit_last),
      .tail_frames_o (tail_frames),
      .free_valid_i  (free_valid),
      .free_charge_i (free_charge),
      .rx_ctrl_o     (rx_ctrl),
      .frame_bad_o   (frame_bad),
      .duplicate_o   (duplicate),
      .expected_seq_o(expected_seq),
      .events_o      (receiver_events)
  );

  mo_ram_2p #(
      .Width(WordWidth),
      .Depth(Cfg.BufWords)
  ) u_receive_buf (
      .clk_i    (clk),
      .rd_req_i (buf_rd),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_data),
      .wr_req_i (buf_wr),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(buf_wr_data)
  );

  mo_link_deliver #(
      .Cfg(Cfg)
  ) u_deliver (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .session_i     (session),
      .flush_i       (flush),
      .run_i         (up_run),
      .commit_valid_i(commit_valid),
      .commit_bytes_i(commit_bytes),
      .commit_first_i(commit_first),
      .commit_last_i (commit_last),
      .tail_frames_i (tail_frames),
      .buf_rd_o      (buf_rd),
      .buf_rd_addr_o (buf_rd_addr),
      .buf_rd_data_i (buf_rd_data),
      .free_valid_o  (free_valid),
      .free_charge_o (free_charge),
      .credit_limit_o(credit_limit),
      .credit_rise_o (credit_rise),
      .up_data_o     (up_data),
      .up_keep_o     (up_keep),
      .up_last_o     (up_last),
      .up_valid_o    (up_valid),
      .up_ready_i    (up_ready),
      .events_o      (deliver_events)
  );

  // REFERENCE CODING
  // Both CRCs are computed bit by bit here, as the specification states them.
  function automatic logic [31:0] ref_crc32(input logic [WordWidth-1:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[k]) begin
      for (int i = WordWidth - 1; i >= 0; i--) begin
        logic feedback;
        feedback = crc[31] ^ words[k][i];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ 32'h04C1_1DB7;
      end
    end
    return crc;
  endfunction

  function automatic logic [WordWidth-1:0] ref_seal(input logic [WordWidth-1:0] word);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = WordWidth - 1; i >= 16; i--) begin
      logic feedback;
      feedback = crc[15] ^ word[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    word[15:0] = crc;
    return word;
  endfunction

  function automatic int ref_words(input int bytes);
    return (bytes + 7) / 8;
  endfunction

  function automatic int ref_charge(input int bytes);
    return (ref_words(bytes) < 8) ? 8 : ref_words(bytes);
  endfunction

  // PACKETS AND FRAMES
  class tb_frame;
    int                   seq;
    int                   bytes;
    bit                   first;
    bit                   last;
    logic [WordWidth-1:0] payload                                        [$];
    int                   packet;  // index into the expected packet list
  endclass

  typedef byte unsigned byte_q_t[$];

  byte_q_t sent_packets[$];  // packets in the order they must arrive
  tb_frame history[256];  // last frame sent with each number
  tb_frame new_frames[$];  // frames cut from packets, not yet sent
  int max_payload = 256;
  int stop_cycle = -1;  // send_all stops sending from this cycle

  task automatic make_packet(input int length);
    byte_q_t bytes;
    int      offset;
    int      index;
    for (int i = 0; i < length; i++) bytes.push_back(byte'($urandom));
    index = sent_packets.size();
    sent_packets.push_back(bytes);
    offset = 0;
    while (offset < length) begin
      tb_frame frame;
      int      count;
      frame = new();
      count = (length - offset > max_payload) ? max_payload : length - offset;
      frame.bytes = count;
      frame.first = (offset == 0);
      frame.last = (offset + count == length);
      frame.packet = index;
      for (int w = 0; w < ref_words(count); w++) begin
        logic [WordWidth-1:0] word;
        word = '0;
        for (int b = 0; b < 8; b++) begin
          if (offset + 8 * w + b < offset + count) word[8*b+:8] = bytes[offset+8*w+b];
        end
        frame.payload.push_back(word);
      end
      new_frames.push_back(frame);
      offset += count;
    end
  endtask

  function automatic logic [WordWidth-1:0] ref_start(input int seq, input int bytes,
                                                     input bit first, input bit last);
    logic [WordWidth-1:0] word;
    word = '0;
    word[63:56] = 8'h07;
    word[55:48] = 8'(seq);
    word[47:40] = 8'(bytes - 1);
    word[39] = first;
    word[38] = last;
    return word;
  endfunction

  function automatic logic [WordWidth-1:0] ref_end(input logic [31:0] crc);
    logic [WordWidth-1:0] word;
    word = '0;
    word[63:56] = 8'h38;
    word[31:0] = crc;
    return word;
  endfunction

  // PHY DRIVER
  typedef struct {
    logic [WordWidth-1:0] data;
    bit                   ctrl;
    bit                   err;
    bit                   mark;  // end word whose delivery latency is measured
  } phy_word_t;

  phy_word_t phy_queue       [$];
  int        gap_percent = 0;
  int        mark_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_valid <= 1'b0;
    end else if (phy_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
      phy_word_t word;
      word = phy_queue.pop_front();
      phy_valid <= 1'b1;
      phy_data  <= word.data;
      phy_ctrl  <= word.ctrl;
      phy_err   <= word.err;
      if (word.mark) mark_cycle <= cycle;
    end else begin
      phy_valid <= 1'b0;
      phy_data  <= 'x;
      phy_ctrl  <= 1'bx;
      phy_err   <= 1'bx;
    end
  end

  function automatic void put(input logic [WordWidth-1:0] data, input bit ctrl, input bit err = 0,
                              input bit mark = 0);
    phy_word_t word;
    word.data = data;
    word.ctrl = ctrl;
    word.err  = err;
    word.mark = mark;
    phy_queue.push_back(word);
  endfunction

  // EXPECTED RESULTS
  typedef enum int {
    FrameOk,
    FrameCrc,  // payload bit flipped
    FrameSymbol,  // symbol error on one word
    FrameBroken,  // cut by a good AFC
    FrameLength,  // byte count disagrees with the words, good CRC
    FrameNoEnd  // end word lost, the next start word breaks it
  } damage_e;

  int exp_expected = 0;  // expected number at the receiver
  int exp_commits = 0;
  int exp_crc = 0;
  int exp_frame = 0;
  int exp_seq = 0;
  int exp_duplicate = 0;
  int exp_ctrl_error = 0;
  int exp_discard = 0;
  int exp_afc = 0;
  int exp_nac = 0;
  int session_charge = 0;  // charge of frames committed in this session
  int charged = 0;  // charge sent for the first time in this session
  rx_ctrl_t exp_ctrl[$];

  // Books a good control word that the receiver must report.
  function automatic void expect_ctrl(input logic [WordWidth-1:0] word);
    rx_ctrl_t ctrl;
    ctrl = '0;
    ctrl.afc = (word[63:56] == 8'hC1);
    ctrl.nac = (word[63:56] == 8'hE6);
    ctrl.init = (word[63:56] == 8'h9A);
    ctrl.seq = word[55:48];
    ctrl.limit = word[47:32];
    ctrl.buf_size = word[55:40];
    ctrl.heard = word[39];
    exp_ctrl.push_back(ctrl);
    exp_afc += int'(ctrl.afc);
    exp_nac += int'(ctrl.nac);
  endfunction

  // Sends one frame and books the outcome the specification gives it.
  task automatic send_frame(input tb_frame frame, input damage_e damage, input bit up = 1);
    logic [WordWidth-1:0] words                                       [$];
    logic [WordWidth-1:0] start;
    int                   claimed;
    int                   diff;
    int                   flag;  // word that carries the symbol error
    bit                   mark;
    claimed = frame.bytes;
    if (damage == FrameLength) begin
      claimed = (frame.bytes > 8) ? frame.bytes - 8 : frame.bytes + 8;
    end
    start = ref_start(frame.seq, claimed, frame.first, frame.last);
    words.push_back(start);
    foreach (frame.payload[i]) words.push_back(frame.payload[i]);
    mark = frame.first && damage == FrameOk;
    flag = (damage == FrameSymbol) ? $urandom_range(frame.payload.size() + 1) : -1;
    put(start, 1, flag == 0);
    for (int i = 0; i < frame.payload.size(); i++) begin
      logic [WordWidth-1:0] word;
      word = frame.payload[i];
      if (damage == FrameCrc && i == frame.payload.size() / 2)
        word = word ^ (64'd1 << $urandom_range(63));
      if (damage == FrameBroken && i == frame.payload.size() / 2) begin
        logic [WordWidth-1:0] afc;
        afc = ref_seal({8'hC1, 8'($urandom), 16'($urandom), 32'h0});
        put(afc, 1);
        if (up) expect_ctrl(afc);
        break;
      end
      put(word, 0, flag == i + 1);
    end
    if (damage != FrameBroken && damage != FrameNoEnd) begin
      put(ref_end(ref_crc32(words)), 1, flag == frame.payload.size() + 1, mark);
    end

    if (!up) begin
      exp_discard++;
      return;
    end
    diff = (exp_expected - frame.seq) & 8'hFF;
    case (damage)
      FrameCrc, FrameSymbol: exp_crc++;
      FrameBroken, FrameLength, FrameNoEnd: exp_frame++;
      default: begin
        if (diff == 0) begin
          exp_commits++;
          exp_expected = (exp_expected + 1) & 8'hFF;
          session_charge += ref_charge(frame.bytes);
        end else if (diff <= 64) begin
          exp_duplicate++;
        end else begin
          exp_seq++;
        end
      end
    endcase
  endtask

  // Waits until the advertised credit covers a new frame.
  task automatic wait_credit(input int charge);
    int guard;
    guard = 0;
    while (((int'(credit_limit) - charged) & 16'hFFFF) < charge) begin
      @(posedge clk);
      guard++;
      if (guard > IdleBound) begin
        $error("no credit for a %0d-word charge: limit %0d, charged %0d", charge, credit_limit,
               charged);
        errors++;
        return;
      end
    end
    charged += charge;
  endtask

  task automatic wait_phy_empty();
    while (phy_queue.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  // UPPER SINK
  function automatic bit same_bytes(input byte_q_t got, input byte_q_t want);
    if (got.size() != want.size()) return 0;
    foreach (got[i]) if (got[i] != want[i]) return 0;
    return 1;
  endfunction

  int      ready_percent = 100;
  byte_q_t got_bytes;
  int      got_packets = 0;
  int      cut_packets = 0;
  int      beats = 0;
  int      first_beat_cycle = -1;
  int      last_beat_cycle = -1;
  int      latency_worst = 0;
  bit      latency_armed = 0;
  bit      cut_allowed = 0;
  int      cut_bytes = -1;  // bytes a cut packet must carry, if known
  int      upper_ended = 0;  // packets the upper side gave up in its reset

  always @(posedge clk) begin
    if (!rst_n || !up_run) begin
      up_ready <= 1'b0;
    end else begin
      up_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // The upper side in reset sees no beat and drops the packet it was taking.
  always @(posedge clk) begin
    if (rst_n && !up_run) begin
      if (up_valid) begin
        $error("beat offered while the upper side is in reset");
        errors++;
      end
      if (got_bytes.size() != 0) begin
        got_bytes.delete();
        got_packets++;
        upper_ended++;
      end
    end
  end

  bit debug = 0;
  always @(posedge clk) begin
    if (debug && rst_n) begin
      if (commit_valid)
        $display(
            "%0d commit bytes %0d first %0d last %0d tail %0d",
            cycle,
            commit_bytes,
            commit_first,
            commit_last,
            tail_frames
        );
      if (flush)
        $display(
            "%0d flush tail %0d cur_open %0d out %0d",
            cycle,
            tail_frames,
            u_deliver.cur_open_q,
            u_deliver.out_count_q
        );
      if (up_valid && up_ready) $display("%0d beat last %0d keep %02x", cycle, up_last, up_keep);
      if (u_receiver.first_payload)
        $display(
            "%0d first seq %0d exp %0d hit %0d fits %0d free %0d charge %0d ret %0d/%0d write %0d",
            cycle,
            u_receiver.frame_seq_q,
            u_receiver.expected_q,
            u_receiver.seq_hit,
            u_receiver.fits,
            u_receiver.free_q,
            u_receiver.frame_charge_q,
            u_receiver.start_return_q,
            u_receiver.need,
            u_receiver.write_start
        );
      if (receiver_events.frame_error) $display("%0d frame error", cycle);
      if (receiver_events.crc_error) $display("%0d crc error", cycle);
      if (free_valid)
        $display("%0d free %0d discard %0d", cycle, free_charge, deliver_events.rx_discard_tail);
    end
    if (rst_n && up_valid && latency_armed && mark_cycle >= 0) begin
      int latency;
      latency = cycle - 1 - mark_cycle;
      if (latency > latency_worst) latency_worst = latency;
      latency_armed = 0;
    end
    if (rst_n && up_valid && up_ready) begin
      beats++;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      if (up_last && up_keep == '0) begin
        // A packet cut by the link going down ends with an empty beat.
        if (!cut_allowed || got_packets >= sent_packets.size()) begin
          $error("unexpected cut beat");
          errors++;
        end else begin
          byte_q_t want;
          want = sent_packets[got_packets];
          if (got_bytes.size() >= want.size()) begin
            $error("cut packet %0d holds all its %0d bytes", got_packets, want.size());
            errors++;
          end
          if (cut_bytes >= 0 && got_bytes.size() != cut_bytes) begin
            $error("cut packet %0d holds %0d bytes, its committed frames %0d", got_packets,
                   got_bytes.size(), cut_bytes);
            errors++;
          end
          foreach (got_bytes[i]) begin
            if (got_bytes[i] != want[i]) begin
              $error("cut packet %0d byte %0d: got %02x want %02x", got_packets, i, got_bytes[i],
                     want[i]);
              errors++;
              break;
            end
          end
          cut_packets++;
          got_packets++;
          got_bytes.delete();
        end
      end else begin
        int count;
        count = 8;
        if (up_last) begin
          count = 0;
          for (int b = 0; b < 8; b++) if (up_keep[b]) count = b + 1;
        end else if (up_keep != '1) begin
          $error("keep %02x on a beat that is not last", up_keep);
          errors++;
        end
        for (int b = 0; b < count; b++) got_bytes.push_back(up_data[8*b+:8]);
        if (up_last) begin
          if (got_packets >= sent_packets.size()) begin
            $error("packet %0d delivered but never sent", got_packets);
            errors++;
          end else if (!same_bytes(got_bytes, sent_packets[got_packets])) begin
            $error("packet %0d differs: %0d bytes, want %0d", got_packets, got_bytes.size(),
                   sent_packets[got_packets].size());
            errors++;
          end
          got_packets++;
          got_bytes.delete();
        end
      end
    end
  end

  // EVENT COUNTS
  int got_commits = 0;
  int whole_committed = 0;
  int got_crc = 0;
  int got_frame = 0;
  int got_seq = 0;
  int got_duplicate = 0;
  int got_ctrl_error = 0;
  int got_discard = 0;
  int got_tail_discard = 0;
  int got_packet_discard = 0;
  int got_afc = 0;
  int got_nac = 0;
  int got_bad = 0;
  int got_dup_pulses = 0;
  int quiet_until = 0;  // the limit is set again at a session start
  credit_t last_limit;
  link_events_t ReceiverFields;
  link_events_t DeliverFields;

  initial begin
    ReceiverFields = '0;
    ReceiverFields.frame_committed = 1'b1;
    ReceiverFields.crc_error = 1'b1;
    ReceiverFields.frame_error = 1'b1;
    ReceiverFields.seq_error = 1'b1;
    ReceiverFields.duplicate = 1'b1;
    ReceiverFields.ctrl_error = 1'b1;
    ReceiverFields.nac_received = 1'b1;
    ReceiverFields.afc_received = 1'b1;
    ReceiverFields.rx_discard_frame = 1'b1;
    DeliverFields = '0;
    DeliverFields.rx_discard_tail = 1'b1;
    DeliverFields.rx_discard_packet = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      got_commits += int'(receiver_events.frame_committed);
      whole_committed += int'(commit_valid && commit_last);
      got_crc += int'(receiver_events.crc_error);
      got_frame += int'(receiver_events.frame_error);
      got_seq += int'(receiver_events.seq_error);
      got_duplicate += int'(receiver_events.duplicate);
      got_ctrl_error += int'(receiver_events.ctrl_error);
      got_discard += int'(receiver_events.rx_discard_frame);
      got_tail_discard += int'(deliver_events.rx_discard_tail);
      got_packet_discard += int'(deliver_events.rx_discard_packet);
      got_afc += int'(receiver_events.afc_received);
      got_nac += int'(receiver_events.nac_received);
      got_bad += int'(frame_bad);
      got_dup_pulses += int'(duplicate);
      if (commit_valid != receiver_events.frame_committed) begin
        $error("commit and its event disagree");
        errors++;
      end
      if ((receiver_events & ~ReceiverFields) != '0 || (deliver_events & ~DeliverFields) != '0) begin
        $error("event fields driven by the wrong unit");
        errors++;
      end
      if (rx_ctrl.afc || rx_ctrl.nac || rx_ctrl.init) begin
        if (exp_ctrl.size() == 0) begin
          $error("control word reported but none sent");
          errors++;
        end else begin
          rx_ctrl_t want;
          want = exp_ctrl.pop_front();
          if (rx_ctrl != want) begin
            $error("control word %h, want %h", rx_ctrl, want);
            errors++;
          end
        end
      end
      // The limit never falls within a session, and every rise is flagged.
      if (cycle >= quiet_until && credit_limit != last_limit) begin
        if (((int'(credit_limit) - int'(last_limit)) & 16'hFFFF) >= 16'h8000) begin
          $error("credit limit fell from %0d to %0d", last_limit, credit_limit);
          errors++;
        end
        if (!credit_rise) begin
          $error("credit limit rose without credit_rise");
          errors++;
        end
      end
      if (cycle >= quiet_until && credit_rise && credit_limit == last_limit) begin
        $error("credit_rise without a new limit");
        errors++;
      end
      last_limit <= credit_limit;
    end
  end

  // STEPS
  task automatic reset_dut();
    state   = LinkDown;
    session = 1'b0;
    flush   = 1'b0;
    rst_n   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    quiet_until = cycle + 4;
    repeat (2) @(posedge clk);
  endtask

  task automatic go_state(input link_state_e next);
    @(posedge clk);
    if (next == LinkInit) begin
      session <= 1'b1;
      quiet_until = cycle + 8;
    end
    if (next == LinkDown && state != LinkDown) flush <= 1'b1;
    state <= next;
    @(posedge clk);
    session <= 1'b0;
    flush   <= 1'b0;
  endtask

  task automatic bring_up();
    go_state(LinkInit);
    exp_expected = 0;
    charged = 0;
    session_charge = 0;
    repeat (4) @(posedge clk);
    go_state(LinkUp);
  endtask

  // Sends every new frame once, with credit, damaging some and replaying them.
  task automatic send_all(input int damage_percent, input int extra_percent);
    while (new_frames.size() != 0) begin
      tb_frame frame;
      int      seq;
      int      ahead_count;
      if (stop_cycle >= 0 && cycle >= stop_cycle) return;
      frame = new_frames.pop_front();
      wait_credit(ref_charge(frame.bytes));
      seq = exp_expected;
      frame.seq = seq;
      history[seq] = frame;

      // Stray words, bad and good control words between frames
      if ($urandom_range(99) < extra_percent) begin
        logic [WordWidth-1:0] word;
        int count;
        case ($urandom_range(
            4
        ))
          0: begin
            count = $urandom_range(3, 1);
            for (int i = 0; i < count; i++) put(64'($urandom), 0);
            exp_frame++;
          end
          1: begin
            word = ref_seal({8'hE6, 8'($urandom), 48'h0});
            word = word ^ (64'd1 << $urandom_range(63, 16));
            put(word, 1);
            exp_ctrl_error++;
          end
          2: begin
            put(ref_seal({8'h55, 24'($urandom), 32'($urandom)}), 1);
            exp_ctrl_error++;
          end
          3: begin
            word = ref_seal({8'hE6, 8'($urandom), 16'($urandom), 32'h0});
            put(word, 1);
            expect_ctrl(word);
          end
          default: begin
            word = ref_seal({8'h9A, 16'($urandom), 1'($urandom), 39'h0});
            // The error flag on a control word drops it as bad.
            if ($urandom_range(3) == 0) begin
              put(word, 1, 1);
              exp_ctrl_error++;
            end else begin
              put(word, 1);
              expect_ctrl(word);
            end
          end
        endcase
      end

      if ($urandom_range(99) < damage_percent) begin
        damage_e damage;
        damage = damage_e'($urandom_range(5, 1));
        send_frame(frame, damage);
        // Frames sent on before the replay arrive out of order.
        ahead_count = $urandom_range(2);
        for (int i = 0; i < ahead_count && i < new_frames.size(); i++) begin
          tb_frame ahead;
          ahead = new();
          ahead.seq = (seq + 1 + i) & 8'hFF;
          ahead.bytes = new_frames[i].bytes;
          ahead.first = new_frames[i].first;
          ahead.last = new_frames[i].last;
          ahead.payload = new_frames[i].payload;
          send_frame(ahead, FrameOk);
        end
        // A duplicate of a committed frame now and then
        if ($urandom_range(3) == 0 && history[(seq+255)&8'hFF] != null) begin
          send_frame(history[(seq+255)&8'hFF], FrameOk);
        end
        send_frame(frame, FrameOk);
      end else begin
        send_frame(frame, FrameOk);
      end
    end
  endtask

  task automatic wait_delivered();
    int guard;
    guard = 0;
    wait_phy_empty();
    while (got_packets < sent_packets.size() && guard < IdleBound) begin
      @(posedge clk);
      guard++;
    end
    repeat (16) @(posedge clk);
  endtask

  task automatic check_counts();
    if (got_packets != sent_packets.size()) begin
      $error("%0d packets delivered, want %0d", got_packets, sent_packets.size());
      errors++;
    end
    if (got_commits != exp_commits || got_crc != exp_crc || got_frame != exp_frame
        || got_seq != exp_seq || got_duplicate != exp_duplicate
        || got_ctrl_error != exp_ctrl_error || got_discard != exp_discard || got_afc != exp_afc
        || got_nac != exp_nac) begin
      $display("events got/want: commit %0d/%0d crc %0d/%0d frame %0d/%0d seq %0d/%0d",
               got_commits, exp_commits, got_crc, exp_crc, got_frame, exp_frame, got_seq, exp_seq);
      $display("events got/want: dup %0d/%0d ctrl %0d/%0d discard %0d/%0d afc %0d/%0d nac %0d/%0d",
               got_duplicate, exp_duplicate, got_ctrl_error, exp_ctrl_error, got_discard,
               exp_discard, got_afc, exp_afc, got_nac, exp_nac);
      $error("event counts differ");
      errors++;
    end
    if (got_bad != exp_crc + exp_frame + exp_seq || got_dup_pulses != exp_duplicate) begin
      $error("frame_bad %0d and duplicate %0d pulses, want %0d and %0d", got_bad, got_dup_pulses,
             exp_crc + exp_frame + exp_seq, exp_duplicate);
      errors++;
    end
    if (exp_ctrl.size() != 0) begin
      $error("%0d control words never reported", exp_ctrl.size());
      errors++;
    end
  endtask

  // With the buffer empty the limit is the buffer size plus every charge committed.
  task automatic check_limit();
    int want;
    want = (Cfg.BufWords + session_charge) & 16'hFFFF;
    if (int'(credit_limit) != want) begin
      $error("credit limit %0d, want %0d", credit_limit, want);
      errors++;
    end
  endtask

  // TESTS
  task automatic test_clean();
    bring_up();
    gap_percent   = 20;
    ready_percent = 70;
    for (int p = 0; p < 40; p++) begin
      max_payload = 8 * $urandom_range(32, 1);
      make_packet($urandom_range(700, 1));
      send_all(0, 0);
    end
    wait_delivered();
    check_counts();
    check_limit();
  endtask

  task automatic test_errors();
    bring_up();
    gap_percent   = 10;
    ready_percent = 80;
    for (int p = 0; p < 60; p++) begin
      max_payload = 8 * $urandom_range(32, 1);
      make_packet($urandom_range(600, 1));
      send_all(30, 30);
    end
    wait_delivered();
    check_counts();
    check_limit();
  endtask

  // Back-to-back words, short frames and a slow upper side keep the buffer full.
  task automatic test_pressure();
    bring_up();
    gap_percent   = 0;
    ready_percent = 30;
    for (int p = 0; p < 80; p++) begin
      max_payload = ($urandom_range(1) == 0) ? 8 : 256;
      make_packet($urandom_range(300, 1));
      send_all(15, 10);
    end
    wait_delivered();
    check_counts();
    check_limit();
  endtask

  task automatic test_latency();
    bring_up();
    gap_percent   = 0;
    ready_percent = 100;
    for (int p = 0; p < 30; p++) begin
      max_payload = 8 * $urandom_range(32, 1);
      make_packet($urandom_range(512, 1));
      latency_armed = 1;
      send_all(0, 0);
      wait_delivered();
    end
    $display("worst latency from end word to first beat: %0d cycles", latency_worst);
    if (latency_worst > LatencyBound || latency_worst == 0) begin
      $error("latency %0d cycles, bound %0d", latency_worst, LatencyBound);
      errors++;
    end
    check_counts();
    check_limit();
  endtask

  // Frames wait in the buffer, then the upper side takes them with ready held high.
  task automatic test_full_rate();
    int words;
    bring_up();
    gap_percent = 0;
    ready_percent = 0;
    words = 0;
    max_payload = 256;
    for (int p = 0; p < 4; p++) begin
      int length;
      length = (Cfg.BufWords / 4 - 8) * 8 - $urandom_range(7);
      make_packet(length);
      words += ref_words(length);
    end
    send_all(0, 0);
    wait_phy_empty();
    repeat (20) @(posedge clk);
    first_beat_cycle = -1;
    ready_percent = 100;
    wait_delivered();
    $display("%0d beats in %0d cycles", beats, last_beat_cycle - first_beat_cycle + 1);
    if (beats != words || last_beat_cycle - first_beat_cycle + 1 != beats) begin
      $error("%0d beats over %0d cycles, want %0d in as many", beats,
             last_beat_cycle - first_beat_cycle + 1, words);
      errors++;
    end
    check_counts();
    check_limit();
  endtask

  // With the upper side stalled, frames beyond the free space have no room.
  task automatic test_no_room();
    int used;
    bring_up();
    gap_percent = 0;
    ready_percent = 0;
    used = 0;
    max_payload = 64;
    for (int p = 0; p < Cfg.BufWords / 8 + 4; p++) begin
      tb_frame frame;
      make_packet(64);
      frame = new_frames.pop_front();
      frame.seq = exp_expected;
      if (used + ref_charge(frame.bytes) > Cfg.BufWords) begin
        // Not written, so the same frame is refused again and again.
        send_frame(frame, FrameOk);
        exp_commits--;
        exp_frame++;
        exp_expected = (exp_expected + 255) & 8'hFF;
        session_charge -= ref_charge(frame.bytes);
        void'(sent_packets.pop_back());
      end else begin
        send_frame(frame, FrameOk);
        used += ref_charge(frame.bytes);
      end
    end
    wait_phy_empty();
    ready_percent = 100;
    wait_delivered();
    check_counts();
    check_limit();
  endtask

  localparam int Offsets[6] = '{-1, -64, -65, 1, 127, 128};

  // Frames outside Up are discarded, control words count in Init only.
  task automatic test_states();
    tb_frame frame;
    gap_percent   = 0;
    ready_percent = 100;
    max_payload   = 64;
    make_packet(40);
    frame = new_frames.pop_front();
    void'(sent_packets.pop_back());
    frame.seq = 0;
    // Down drops everything silently
    put(ref_seal({8'hC1, 56'h0}), 1);
    send_frame(frame, FrameOk, 0);
    put(64'h1234, 0);
    put(ref_seal({8'h55, 56'h0}), 1);
    wait_phy_empty();
    go_state(LinkInit);
    put(ref_seal({8'hC1, 8'h12, 16'h3456, 32'h0}), 1);
    expect_ctrl(ref_seal({8'hC1, 8'h12, 16'h3456, 32'h0}));
    put(ref_seal({8'h55, 56'h0}), 1);
    exp_ctrl_error++;
    send_frame(frame, FrameOk, 0);
    send_frame(frame, FrameCrc, 0);
    wait_phy_empty();
    go_state(LinkUp);
    exp_expected = 0;
    max_payload  = 8 * $urandom_range(32, 1);
    for (int p = 0; p < 10; p++) begin
      make_packet($urandom_range(500, 1));
      send_all(10, 20);
    end

    // Numbers at the edges of the duplicate span
    foreach (Offsets[i]) begin
      tb_frame stale;
      stale = new();
      stale.seq = (exp_expected + Offsets[i]) & 8'hFF;
      stale.bytes = 8 * $urandom_range(32, 1);
      stale.first = 1'b1;
      stale.last = 1'b1;
      for (int w = 0; w < stale.bytes / 8; w++) stale.payload.push_back({$urandom, $urandom});
      send_frame(stale, FrameOk);
    end
    wait_delivered();
    check_counts();
    check_limit();
  endtask

  // Checks what the upper side got after a flush: every packet whole when
  // the link went down, then at most the cut packet, ended by an empty beat.
  task automatic check_after_flush(input int whole);
    if (got_bytes.size() != 0) begin
      $error("a packet was left open upstream after the flush");
      errors++;
    end
    if (got_packets < whole || got_packets > whole + 1) begin
      $error("%0d packets after the flush, want %0d whole ones and at most one cut", got_packets,
             whole);
      errors++;
    end
    if (got_packets == whole + 1 && cut_packets == 0) begin
      $error("the packet after the whole ones was not cut");
      errors++;
    end
    while (sent_packets.size() > got_packets) void'(sent_packets.pop_back());
    new_frames.delete();
  endtask

  // The link goes down inside a packet. Whole packets still arrive, the cut
  // packet ends with an empty beat if it had started, and its frames are dropped.
  task automatic test_down();
    int tail;
    int whole;
    bit stalled;
    bring_up();
    gap_percent = 0;
    stalled = ($urandom_range(1) == 0);
    ready_percent = stalled ? 0 : 40;
    cut_allowed = 1;
    max_payload = 8 * $urandom_range(8, 1);
    // A stalled upper side must leave room for every frame of the test.
    for (int p = 0; p < 3; p++) begin
      make_packet(stalled ? $urandom_range(max_payload, 1) : $urandom_range(200, 1));
      send_all(0, 0);
    end
    whole = sent_packets.size();

    // Only the first frames of the next packet are sent.
    make_packet(max_payload * 4);
    tail = $urandom_range(3, 1);
    for (int i = 0; i < tail; i++) begin
      tb_frame frame;
      frame = new_frames.pop_front();
      frame.seq = exp_expected;
      send_frame(frame, FrameOk);
    end
    wait_phy_empty();
    repeat ($urandom_range(30)) @(posedge clk);
    go_state(LinkDown);
    ready_percent = 60;
    repeat (300) @(posedge clk);
    check_after_flush(whole);
    if (got_tail_discard > tail || (stalled && got_tail_discard != tail)) begin
      $error("%0d tail frames discarded, %0d were committed", got_tail_discard, tail);
      errors++;
    end
    check_limit();

    // A new session starts at number 0 and delivers whole packets again.
    cut_allowed = 0;
    bring_up();
    for (int p = 0; p < 10; p++) begin
      max_payload = 8 * $urandom_range(32, 1);
      make_packet($urandom_range(500, 1));
      send_all(10, 10);
    end
    wait_delivered();
    check_counts();
    check_limit();
  endtask

  // The link goes down at random points of busy traffic.
  task automatic test_down_random();
    for (int round = 0; round < 8; round++) begin
      int whole;
      bring_up();
      gap_percent = 5;
      ready_percent = (round % 2 == 0) ? 20 : 70;
      cut_allowed = 1;
      whole_committed = 0;
      whole = got_packets;
      for (int p = 0; p < 6; p++) begin
        max_payload = 8 * $urandom_range(32, 1);
        make_packet($urandom_range(400, 1));
      end
      stop_cycle = cycle + $urandom_range(400, 20);
      send_all(10, 10);
      while (cycle < stop_cycle) @(posedge clk);
      stop_cycle = -1;
      go_state(LinkDown);
      phy_queue.delete();
      ready_percent = 70;
      repeat (400) @(posedge clk);
      check_after_flush(whole + whole_committed);
      exp_ctrl.delete();
    end
    cut_allowed = 0;
    bring_up();
    for (int p = 0; p < 10; p++) begin
      max_payload = 8 * $urandom_range(32, 1);
      make_packet($urandom_range(500, 1));
      send_all(0, 0);
    end
    wait_delivered();
    if (got_packets != sent_packets.size()) begin
      $error("%0d packets delivered, want %0d", got_packets, sent_packets.size());
      errors++;
    end
    check_limit();
  endtask

  // BUFFER WRAP
  int wrap_writes = 0;  // writes to the last buffer word
  int wild_writes = 0;  // writes past the buffer

  always @(posedge clk) begin
    if (rst_n && buf_wr) begin
      if (int'(buf_wr_addr) == Cfg.BufWords - 1) wrap_writes <= wrap_writes + 1;
      if (int'(buf_wr_addr) >= Cfg.BufWords) wild_writes <= wild_writes + 1;
    end
  end

  // Frames of 23 words straddle the end of the buffer at ever new points, and
  // delivery must read them back across it.
  task automatic test_buffer_wrap();
    int words;
    bring_up();
    gap_percent = 0;
    ready_percent = 60;
    max_payload = 184;
    words = 0;
    while (words < 4 * Cfg.BufWords) begin
      int length;
      length = $urandom_range(600, 150);
      make_packet(length);
      words += ref_words(length);
      send_all(0, 0);
    end
    wait_delivered();
    check_counts();
    check_limit();
    if (wrap_writes < 3 || wild_writes != 0) begin
      $error("buffer wrapped %0d times with %0d writes past it, want 3 or more and none",
             wrap_writes, wild_writes);
      errors++;
    end
    $display("buffer wrap: %0d words in %0d packets, %0d wraps of a %0d-word buffer", words,
             sent_packets.size(), wrap_writes, Cfg.BufWords);
  endtask

  // UPPER SIDE RESET AND CUT PACKETS
  // Sends the next frames waiting, in order and with credit, and no others.
  task automatic send_frames(input int count);
    for (int i = 0; i < count && new_frames.size() != 0; i++) begin
      tb_frame frame;
      frame = new_frames.pop_front();
      wait_credit(ref_charge(frame.bytes));
      frame.seq = exp_expected;
      history[frame.seq] = frame;
      send_frame(frame, FrameOk);
    end
  endtask

  // Waits until the upper side has taken the given bytes of packet index.
  task automatic wait_taken(input int index, input int bytes);
    int guard;
    guard = 0;
    @(negedge clk);
    while (!(got_packets == index && got_bytes.size() >= bytes) && guard < IdleBound) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= IdleBound) begin
      $error("packet %0d never reached %0d bytes upstream", index, bytes);
      errors++;
    end
  endtask

  // Holds the upper side in reset for a few cycles, from a falling edge.
  task automatic upper_reset();
    up_run = 1'b0;
    repeat ($urandom_range(5, 1)) @(negedge clk);
    up_run = 1'b1;
  endtask

  function automatic int frame_count(input int length);
    return (length + max_payload - 1) / max_payload;
  endfunction

  // The upper side is reset inside a packet, with the rest of the packet
  // committed, still to come, or never to come, and between packets.
  task automatic test_run();
    int want_ended;
    bring_up();
    gap_percent = 0;
    for (int round = 0; round < 24; round++) begin
      int index;
      int length;
      int frames;
      int sent;
      int taken;
      int kind;
      max_payload = 8 * $urandom_range(8, 1);
      ready_percent = $urandom_range(90, 30);
      length = max_payload * $urandom_range(6, 3) - $urandom_range(7);
      frames = frame_count(length);
      index = sent_packets.size();
      kind = round % 4;
      make_packet(length);
      case (kind)
        0: begin
          // Rest of the packet committed
          send_frames(frames);
          taken = 8 * $urandom_range(ref_words(length) - 1, 1);
        end
        1, 2: begin
          // Rest of the packet sent later, or never
          sent = $urandom_range(frames - 1, 1);
          send_frames(sent);
          taken = 8 * $urandom_range(ref_words(sent * max_payload), 1);
        end
        default: begin
          // No beat taken yet, so the packet is kept whole
          send_frames(frames);
          ready_percent = 0;
          taken = 0;
          wait (up_valid);
        end
      endcase
      if (kind != 3) wait_taken(index, taken);
      else @(negedge clk);
      upper_reset();
      if (kind == 1) send_frames(frames);
      new_frames.delete();
      if (kind != 3) want_ended++;
      ready_percent = $urandom_range(90, 30);
      make_packet($urandom_range(300, 1));
      send_all(0, 0);
      wait_delivered();
    end
    check_counts();
    check_limit();
    $display("run: %0d packets ended upstream, %0d counted", upper_ended, got_packet_discard);
    if (upper_ended != want_ended || got_packet_discard != want_ended || got_tail_discard != 0) begin
      $error("%0d packets ended and %0d counted, %0d frames counted apart, want %0d, %0d and 0",
             upper_ended, got_packet_discard, got_tail_discard, want_ended, want_ended);
      errors++;
    end
  endtask

  // The peer's upper side was reset inside a packet, so a first frame follows
  // frames of a packet that never ends. The packet is cut after every beat of
  // its committed frames.
  task automatic test_first_cut();
    bring_up();
    gap_percent = 10;
    cut_allowed = 1;
    for (int round = 0; round < 24; round++) begin
      int length;
      int sent;
      max_payload = 8 * $urandom_range(8, 1);
      ready_percent = (round % 3 == 0) ? 0 : $urandom_range(90, 20);
      length = max_payload * $urandom_range(5, 2) - $urandom_range(7);
      make_packet(length);
      sent = $urandom_range(frame_count(length) - 1, 1);
      send_frames(sent);
      new_frames.delete();
      cut_bytes = sent * max_payload;
      make_packet($urandom_range(300, 1));
      send_all(0, 0);
      wait_phy_empty();
      ready_percent = $urandom_range(90, 20);
      wait_delivered();
    end
    check_counts();
    check_limit();
    $display("first cut: %0d packets cut", cut_packets);
    if (cut_packets != 24 || got_packet_discard != 24 || got_tail_discard != 0) begin
      $error("%0d packets cut, %0d counted, %0d frames counted apart, want 24, 24 and 0",
             cut_packets, got_packet_discard, got_tail_discard);
      errors++;
    end
  endtask

  // MAIN
  string test_name;
  int    seed;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rx_unit_clean";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    debug = $test$plusargs("DEBUG");
    void'($urandom(seed));
    state   = LinkDown;
    session = 1'b0;
    flush   = 1'b0;
    reset_dut();
    case (test_name)
      "rx_unit_clean": test_clean();
      "rx_unit_errors": test_errors();
      "rx_unit_pressure": test_pressure();
      "rx_unit_latency": test_latency();
      "rx_unit_full_rate": test_full_rate();
      "rx_unit_no_room": test_no_room();
      "rx_unit_states": test_states();
      "rx_unit_down": test_down();
      "rx_unit_down_random": test_down_random();
      "rx_unit_buffer_wrap": test_buffer_wrap();
      "rx_unit_run": test_run();
      "rx_unit_first_cut": test_first_cut();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (10) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "timeout");
  end

endmodule
