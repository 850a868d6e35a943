// Unit testbench of the link framer against a modelled frame table and replay buffer.
module tb_link_framer;

  import mo_link_pkg::*;

`ifdef LINK_SMALL
  localparam mo_link_cfg_t Cfg = MoLinkSmallCfg;
`else
  localparam mo_link_cfg_t Cfg = MoLinkDefaultCfg;
`endif
  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);
  localparam int BufWords = Cfg.BufWords;
  localparam int TableDepth = Cfg.TableDepth;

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
  int up_valid_pct = 80;
  int ready_pct = 70;  // push ready outside a stall
  int stall_permil = 0;  // long stretches of push ready low, started per cycle
  int stall_min = 0;
  int stall_max = 0;
  int free_delay_max = 30;
  int link_low_permil = 2;  // link_up low stretches without a flush
  bit free_hold = 1'b0;  // the table frees nothing

  // DUT PORTS
  logic link_up;
  logic link_hold_low = 1'b0;
  logic flush = 1'b0;
  logic run = 1'b1;  // upper side out of reset
  logic [WordWidth-1:0] up_data = '0;
  logic [KeepWidth-1:0] up_keep = '0;
  logic up_last = 1'b0;
  logic up_valid = 1'b0;
  logic up_ready;
  logic wr;
  logic [BufAddrWidth-1:0] wr_addr;
  logic [WordWidth-1:0] wr_data;
  logic push_valid;
  logic push_ready = 1'b0;
  logic [BufAddrWidth-1:0] push_addr;
  bytes_t push_bytes;
  logic push_first;
  logic push_last;
  logic free_valid = 1'b0;
  frame_words_t free_words = '0;
  link_events_t events;

  mo_link_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .max_payload_i(bytes_t'(max_payload)),
      .link_up_i    (link_up),
      .flush_i      (flush),
      .run_i        (run),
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
      .events_o     (events)
  );

  // UPPER SOURCE
  class Packet;
    byte unsigned data[$];
  endclass

  Packet to_send[$];
  Packet to_check[$];
  Packet drv_pkt;
  int    drv_pos = 0;

  task automatic queue_packet(input int length);
    Packet p = new();
    for (int i = 0; i < length; i++) p.data.push_back(8'($urandom));
    to_send.push_back(p);
    to_check.push_back(p);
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
    else if (count == 8 && $urandom_range(1) != 0) up_keep <= 8'h00;
    else up_keep <= 8'((1 << count) - 1);
  endtask

  // An upper side in reset offers nothing and gives up a packet it has begun.
  always @(posedge clk) begin
    if (rst_n) begin
      if (up_valid && up_ready) begin
        drv_pos += 8;
        if (up_last) drv_pkt = null;
      end
      if (!run) begin
        up_valid <= 1'b0;
        if (drv_pkt != null && drv_pos != 0) drv_pkt = null;
      end else if (!up_valid || up_ready) begin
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

  // LINK STATE
  int   link_low_left = 0;

  logic link_low = 1'b0;

  always @(posedge clk) begin
    if (link_low_left > 0) link_low_left--;
    else if ($urandom_range(999) < link_low_permil) link_low_left = $urandom_range(60, 1);
    link_low <= (link_low_left != 0);
  end

  // The link goes down in the cycle of the flush.
  assign link_up = !link_hold_low && !link_low;

  // PUSH READY
  int stall_left = 0;
  int stalls = 0;
  int longest_stall = 0;

  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left--;
      push_ready <= 1'b0;
    end else if ($urandom_range(999) < stall_permil) begin
      stall_left = $urandom_range(stall_max, stall_min);
      stalls++;
      if (stall_left > longest_stall) longest_stall = stall_left;
      push_ready <= 1'b0;
    end else begin
      push_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // REFERENCE FRAMES
  typedef struct {
    int addr;
    int bytes;
    bit first;
    bit last;
    int end_word;  // count of words written once the frame is whole
    int start_word;  // count of words written before its first word
    int packet;
    logic [63:0] words[$];
    int due;
  } frame_t;

  typedef struct {
    int addr;
    logic [63:0] data;
  } write_t;

  frame_t frames_due[$];  // closed or to be closed, not yet taken
  frame_t held[$];  // taken by the table, not yet freed
  write_t writes_due[$];
  logic [63:0] buffer[BufWords];
  int wr_ptr = 0;
  int used = 0;
  int words_written = 0;
  bit in_packet = 1'b0;
  bit draining = 1'b0;
  int packets_taken = 0;
  int packets_cut = 0;
  int packets_ended = 0;  // ended by the upper side's reset
  int ended_open_words = 0;  // words taken back from the open frames
  int ended_at_boundary = 0;  // ended with an empty open frame
  int frames_taken = 0;
  int frames_freed = 0;
  int frames_dropped = 0;
  int discard_events = 0;
  int full_cycles = 0;
  int table_full_cycles = 0;
  int stalled_offers = 0;
  bit held_offer = 1'b0;
  logic [BufAddrWidth-1:0] offer_addr;
  bytes_t offer_bytes;
  logic offer_first;
  logic offer_last;

  // Cut a packet into frames at the current write pointer.
  function automatic void expect_packet(input Packet p);
    int length = p.data.size();
    int words = (length + 7) / 8;
    logic [63:0] packed_words[$];
    for (int w = 0; w < words; w++) begin
      write_t entry;
      entry.addr = (wr_ptr + w) % BufWords;
      entry.data = '0;
      for (int b = 0; b < 8; b++) begin
        if (w * 8 + b < length) entry.data[b*8+:8] = p.data[w*8+b];
      end
      writes_due.push_back(entry);
      packed_words.push_back(entry.data);
    end
    for (int offset = 0; offset < length; offset += max_payload) begin
      frame_t f;
      f.bytes = (length - offset < max_payload) ? length - offset : max_payload;
      f.first = (offset == 0);
      f.last = (offset + f.bytes == length);
      f.addr = (wr_ptr + offset / 8) % BufWords;
      f.end_word = words_written + (offset + f.bytes + 7) / 8;
      f.start_word = words_written + offset / 8;
      f.packet = packets_taken;
      for (int w = 0; w < (f.bytes + 7) / 8; w++) f.words.push_back(packed_words[offset/8+w]);
      frames_due.push_back(f);
    end
    wr_ptr = (wr_ptr + words) % BufWords;
  endfunction

  // The upper side was reset inside a packet. Its closed frames stay due, the
  // words of its open frame are given back, and the next packet is written
  // where the open frame began.
  function automatic void end_packet();
    frame_t open_frame;
    bit found = 1'b0;
    while (frames_due.size() != 0 && frames_due[$].packet == packets_taken - 1
           && frames_due[$].end_word > words_written) begin
      open_frame = frames_due.pop_back();
      found = 1'b1;
    end
    if (!found) begin
      fail("packet open with every frame closed");
      return;
    end
    if (words_written > open_frame.start_word) begin
      used -= words_written - open_frame.start_word;
      ended_open_words += words_written - open_frame.start_word;
    end else begin
      ended_at_boundary++;
    end
    wr_ptr = open_frame.addr;
    writes_due.delete();
    discard_events++;
    packets_ended++;
  endfunction

  function automatic void check_words(input frame_t f, input string when);
    foreach (f.words[w]) begin
      if (buffer[(f.addr+w)%BufWords] !== f.words[w]) begin
        fail($sformatf(
             "%s: word %0d of the frame at %0d is %h, expected %h",
             when,
             w,
             f.addr,
             buffer[(f.addr+w)%BufWords],
             f.words[w]
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit accept;
      bit want_write;
      accept = up_valid && up_ready;

      // Offered descriptor held until taken
      if (held_offer) begin
        if (!push_valid) fail("push valid dropped before the frame was taken");
        else if ({push_addr, push_bytes, push_first, push_last} !==
                 {offer_addr, offer_bytes, offer_first, offer_last}) begin
          fail("frame descriptor changed while offered");
        end
      end
      held_offer  = push_valid && !push_ready && !flush;
      offer_addr  = push_addr;
      offer_bytes = push_bytes;
      offer_first = push_first;
      offer_last  = push_last;
      if (push_valid && !push_ready) stalled_offers++;

      if (accept && !run) fail("beat taken while the upper side is in reset");
      if (flush) begin
        // Frames not yet freed and a packet in progress are lost. A packet that
        // the upper side ends in the same cycle is not drained.
        if (draining) begin
          draining = run && !(accept && up_last);
        end else if (in_packet) begin
          discard_events++;
          packets_cut++;
          draining = run && !(accept && up_last);
        end else if (accept) begin
          fail("first beat of a packet taken in the flush cycle");
        end
        in_packet = 1'b0;
        if (wr) fail("buffer written in the flush cycle");
        frames_dropped += frames_due.size() + held.size();
        frames_due.delete();
        held.delete();
        writes_due.delete();
        wr_ptr = 0;
        used   = 0;
        free_valid <= 1'b0;
      end else begin
        if (!run) begin
          if (in_packet && !draining) end_packet();
          in_packet = 1'b0;
          draining  = 1'b0;
        end

        // Upper beats
        want_write = accept && !draining;
        if (accept && !in_packet && !draining) begin
          if (!link_up) fail("first beat of a packet taken while the link is not up");
          if (to_check.size() == 0) fail("beat taken with no packet sent");
          else begin
            expect_packet(to_check.pop_front());
            packets_taken++;
          end
        end
        if (accept) begin
          if (draining && up_last) draining = 1'b0;
          else if (!draining) in_packet = !up_last;
        end
        if (want_write && used >= BufWords) fail("beat taken with the replay buffer full");
        if (used >= BufWords) full_cycles++;
        if (held.size() >= TableDepth) table_full_cycles++;

        // Buffer writes
        if (wr !== want_write) begin
          fail($sformatf("buffer write %0b, expected %0b", wr, want_write));
        end
        if (wr === 1'b1) begin
          if (writes_due.size() == 0) fail("buffer written with no word due");
          else begin
            write_t entry;
            entry = writes_due.pop_front();
            if (int'(wr_addr) != entry.addr || wr_data !== entry.data) begin
              fail(
                  $sformatf(
                  "write of %h at %0d, expected %h at %0d", wr_data, wr_addr, entry.data, entry.addr
                  ));
            end
          end
          buffer[wr_addr] = wr_data;
          words_written++;
          used++;
        end

        // Frames taken by the table
        if (push_valid && push_ready) begin
          frame_t f;
          if (frames_due.size() == 0) fail("frame pushed that was never sent");
          else begin
            f = frames_due.pop_front();
            if (int'(push_addr) != f.addr || int'(push_bytes) != f.bytes || push_first != f.first
                || push_last != f.last) begin
              fail($sformatf(
                   "frame %0d: addr %0d bytes %0d first %0b last %0b, expected %0d %0d %0b %0b",
                   frames_taken,
                   push_addr,
                   push_bytes,
                   push_first,
                   push_last,
                   f.addr,
                   f.bytes,
                   f.first,
                   f.last
                   ));
            end
            if (words_written - int'(wr) < f.end_word) fail("frame pushed before its last word");
            else check_words(f, "push");
            if (held.size() >= TableDepth) fail("frame pushed with the frame table full");
            f.due = cycle + $urandom_range(free_delay_max, 1);
            held.push_back(f);
            frames_taken++;
          end
        end

        // Frees back to the framer, in order, one per pulse
        if (free_valid) used -= int'(free_words);
        if (held.size() != 0 && held[0].due <= cycle && !free_hold) begin
          frame_t f;
          f = held.pop_front();
          check_words(f, "free");
          free_valid <= 1'b1;
          free_words <= frame_words_t'(f.words.size());
          frames_freed++;
        end else begin
          free_valid <= 1'b0;
        end
      end
    end
  end

  // EVENTS
  int discard_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && events.tx_discard_packet) discard_pulses++;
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

  task automatic send_random(input int count);
    for (int i = 0; i < count; i++) begin
      // Short packets and exact multiples of MAX_PAYLOAD come often.
      case ($urandom_range(
          3
      ))
        0: queue_packet($urandom_range(8, 1));
        1: queue_packet(max_payload * $urandom_range(3, 1));
        default: queue_packet($urandom_range(max_len, min_len));
      endcase
    end
  endtask

  task automatic wait_drained(input int limit);
    int start = cycle;
    while ((to_send.size() != 0 || drv_pkt != null || frames_due.size() != 0 || held.size() != 0
            || push_valid || free_valid) && cycle < start + limit) begin
      @(posedge clk);
    end
    if (cycle >= start + limit) begin
      fail($sformatf(
           "not drained: %0d to send, %0d frames due, %0d held",
           to_send.size(),
           frames_due.size(),
           held.size()
           ));
    end
  endtask

  task automatic link_down();
    int events_before = discard_events;
    int pulses_before = discard_pulses;
    int start;
    @(posedge clk);
    link_hold_low <= 1'b1;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    wait_cycles(3);
    if (discard_pulses - pulses_before != discard_events - events_before) begin
      fail($sformatf(
           "%0d packet discard events, %0d expected",
           discard_pulses - pulses_before,
           discard_events - events_before
           ));
    end
    // The cut packet drains while the link stays down.
    start = cycle;
    while (draining && cycle < start + 2000) @(posedge clk);
    if (draining) fail("cut packet not drained while the link was down");
    wait_cycles($urandom_range(200, 10));
    if (wr) fail("buffer written while the link was down");
    link_hold_low <= 1'b0;
  endtask

  // The upper side is reset for a few cycles, inside a packet or between them.
  task automatic upper_reset();
    @(posedge clk);
    run <= 1'b0;
    wait_cycles($urandom_range(6, 1));
    run <= 1'b1;
  endtask

  // With nothing freed, the buffer takes exactly its own size in words.
  task automatic check_capacity();
    int start_words;
    int last_words;
    int quiet;
    max_payload = 256;
    stall_permil = 0;
    free_hold   = 1'b1;
    start_words = words_written;
    for (int i = 0; i < BufWords / 32 + 2; i++) queue_packet(256);
    last_words = -1;
    quiet = 0;
    while (quiet < 1000) begin
      @(posedge clk);
      if (words_written == last_words) quiet++;
      else quiet = 0;
      last_words = words_written;
    end
    if (words_written - start_words != BufWords) begin
      fail($sformatf(
           "%0d words taken with nothing freed, the buffer holds %0d",
           words_written - start_words,
           BufWords
           ));
    end
    free_hold = 1'b0;
    wait_drained(200000);
  endtask

  // TESTS
  task automatic test_traffic(input int count);
    int start = cycle;
    send_random(count);
    wait_drained(20000 * count);
    $display("traffic: %0d packets, %0d frames, %0d cycles, MAX_PAYLOAD %0d", packets_taken,
             frames_taken, cycle - start, max_payload);
  endtask

  task automatic test_flush(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      send_random($urandom_range(10, 2));
      wait_cycles($urandom_range(800, 5));
      link_down();
    end
    send_random(20);
    wait_drained(400000);
    if (packets_cut == 0) fail("no packet was cut by a flush");
  endtask

  // The upper side is reset at random points, alone or around a link down.
  task automatic test_run(input int rounds, input bit with_flush);
    for (int round = 0; round < rounds; round++) begin
      send_random($urandom_range(8, 2));
      wait_cycles($urandom_range(600, 5));
      if (with_flush && $urandom_range(2) == 0) begin
        fork
          link_down();
          begin
            wait_cycles($urandom_range(3));
            upper_reset();
          end
        join
      end else begin
        upper_reset();
      end
    end
    send_random(20);
    wait_drained(400000);
    wait_cycles(5);
    check_capacity();
    $display("run: %0d packets ended, %0d open-frame words given back, %0d at a frame boundary",
             packets_ended, ended_open_words, ended_at_boundary);
    if (packets_ended == 0 || ended_open_words == 0) fail("no packet was ended inside a frame");
  endtask

  // MAIN
  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "framer_basic";
    void'($urandom(seed));
    max_payload = 8 * $urandom_range(32, 1);
    void'($value$plusargs("MAX_PAYLOAD=%d", max_payload));
    link_hold_low = 1'b0;
    reset_dut();
    case (test_name)
      "framer_basic": test_traffic(400);
      "framer_push_stall": begin
        stall_permil = 3;
        stall_min = 50;
        stall_max = 3000;
        ready_pct = 50;
        free_delay_max = 1500;
        up_valid_pct = 95;
        test_traffic(300);
      end
      "framer_flush": begin
        stall_permil = 5;
        stall_min = 20;
        stall_max = 500;
        test_flush(30);
      end
      "framer_run": test_run(40, 1'b0);
      "framer_run_flush": begin
        stall_permil = 5;
        stall_min = 20;
        stall_max = 500;
        test_run(40, 1'b1);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(20);
    $display(
        "framer: %0d frames taken, %0d freed, %0d dropped, %0d packets cut, %0d stalls (longest %0d)",
        frames_taken, frames_freed, frames_dropped, packets_cut, stalls, longest_stall);
    $display(
        "framer: %0d cycles with a frame offered and not taken, %0d with the buffer full, %0d with the table full",
        stalled_offers, full_cycles, table_full_cycles);
    if (to_check.size() != 0) fail($sformatf("%0d packets never taken", to_check.size()));
    if (writes_due.size() != 0) fail($sformatf("%0d words never written", writes_due.size()));
    if (frames_due.size() != 0) fail($sformatf("%0d frames never pushed", frames_due.size()));
    if (discard_pulses != discard_events) fail("packet discard events do not match cut packets");
    if (test_name == "framer_push_stall" && (stalls == 0 || full_cycles + table_full_cycles == 0)) begin
      fail("the stalls never filled the replay buffer or the frame table");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    #200ms;
    $fatal(1, "timeout");
  end

endmodule
