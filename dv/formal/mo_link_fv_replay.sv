// Proof harness for replay buffer ownership across the framer and the sender.
module mo_link_fv_replay
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = '{BufWords: 64, TableDepth: 4, RxFrames: 8}
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched buffer word, held for the whole trace
    input logic [$clog2(Cfg.BufWords)-1:0] watch_i,

    input link_state_e next_state_i,
    input logic        heard_i,
    input link_cfg_t   cfg_i,

    input logic [KeepWidth-1:0] up_keep_i,
    input logic                 up_last_i,
    input logic                 up_valid_i,

    input rx_ctrl_t  rx_ctrl_i,
    input ctrl_req_t ctrl_req_i,
    input logic      phy_ready_i
);

  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);

  link_state_e                     state;
  logic                            session_start;
  logic                            link_down;
  logic                            session_afc;
  logic                            busy;
  logic                            up_ready;
  logic                            buf_wr;
  logic         [BufAddrWidth-1:0] buf_wr_addr;
  logic                            push_valid;
  logic                            push_ready;
  logic         [BufAddrWidth-1:0] push_addr;
  bytes_t                          push_bytes;
  logic                            push_first;
  logic                            push_last;
  logic                            free_valid;
  frame_words_t                    free_words;
  logic                            buf_rd;
  logic         [BufAddrWidth-1:0] buf_rd_addr;
  logic         [   WordWidth-1:0] phy_data;
  logic                            phy_ctrl;
  logic                            phy_valid;

  // verilator lint_off UNUSEDSIGNAL
  logic         [   WordWidth-1:0] buf_wr_data;
  link_events_t                    framer_events;
  logic                            init_sent;
  logic                            nac_sent;
  logic                            afc_sent;
  logic                            protocol_error;
  logic                            replay_limit;
  logic         [             7:0] unacked;
  logic         [             7:0] table_count;
  logic         [             3:0] replays_no_progress;
  credit_t                         credit_left;
  seq_t                            next_seq;
  seq_t                            oldest_seq;
  link_events_t                    sender_events;
  // verilator lint_on UNUSEDSIGNAL

  // RESET, SETTINGS AND WATCHED WORD
  logic                            started_q = 1'b0;
  link_cfg_t                       cfg_q;
  logic         [BufAddrWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
    watch_q   <= watch_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (cfg_i == cfg_q && watch_i == watch_q);
    end
    assume (cfg_i.max_payload >= bytes_t'(8) && cfg_i.max_payload <= bytes_t'(256)
            && cfg_i.max_payload[2:0] == '0);
    assume (cfg_i.afc_frames >= 5'd1 && cfg_i.afc_frames <= 5'd16);
    assume (cfg_i.afc_timer != '0 && cfg_i.afc_refresh != '0 && cfg_i.nac_timer != '0
            && cfg_i.replay_timer != '0 && cfg_i.init_timer != '0 && cfg_i.replay_limit != '0);
  end

  // LINK STATE
  mo_link_fv_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .next_i       (next_state_i),
      .heard_i      (heard_i),
      .busy_i       (busy),
      .state_o      (state),
      .session_o    (session_start),
      .down_o       (link_down),
      .session_afc_o(session_afc)
  );

  // UPPER STREAM
  logic                 up_wait_q;
  logic [KeepWidth-1:0] up_keep_q;
  logic                 up_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_wait_q <= 1'b0;
    end else begin
      up_wait_q <= up_valid_i && !up_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    up_keep_q <= up_keep_i;
    up_last_q <= up_last_i;
  end

  always_comb begin
    if (rst_ni && up_wait_q) begin
      assume (up_valid_i && up_keep_i == up_keep_q && up_last_i == up_last_q);
    end
  end

  // CONTROL SIDE
  always_comb begin
    if (rst_ni) begin
      assume (32'(rx_ctrl_i.afc) + 32'(rx_ctrl_i.nac) + 32'(rx_ctrl_i.init) <= 1);
      if (state == LinkDown) begin
        assume (!rx_ctrl_i.afc && !rx_ctrl_i.nac && !rx_ctrl_i.init);
      end
      if (ctrl_req_i.init) begin
        assume (state == LinkInit);
      end
      if (ctrl_req_i.nac) begin
        assume (state == LinkUp);
      end
    end
  end

  // UNITS
  mo_link_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .max_payload_i(cfg_i.max_payload),
      .link_up_i    (state == LinkUp),
      .flush_i      (link_down),
      .up_data_i    ('0),
      .up_keep_i    (up_keep_i),
      .up_last_i    (up_last_i),
      .up_valid_i   (up_valid_i),
      .up_ready_o   (up_ready),
      .buf_wr_o     (buf_wr),
      .buf_wr_addr_o(buf_wr_addr),
      .buf_wr_data_o(buf_wr_data),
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

  mo_link_sender #(
      .Cfg(Cfg)
  ) u_sender (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .state_i              (state),
      .session_i            (session_start),
      .flush_i              (link_down),
      .session_afc_i        (session_afc),
      .push_valid_i         (push_valid),
      .push_ready_o         (push_ready),
      .push_addr_i          (push_addr),
      .push_bytes_i         (push_bytes),
      .push_first_i         (push_first),
      .push_last_i          (push_last),
      .free_valid_o         (free_valid),
      .free_words_o         (free_words),
      .buf_rd_o             (buf_rd),
      .buf_rd_addr_o        (buf_rd_addr),
      .buf_rd_data_i        ('0),
      .rx_ctrl_i            (rx_ctrl_i),
      .ctrl_req_i           (ctrl_req_i),
      .init_sent_o          (init_sent),
      .nac_sent_o           (nac_sent),
      .afc_sent_o           (afc_sent),
      .phy_data_o           (phy_data),
      .phy_ctrl_o           (phy_ctrl),
      .phy_valid_o          (phy_valid),
      .phy_ready_i          (phy_ready_i),
      .busy_o               (busy),
      .protocol_error_o     (protocol_error),
      .replay_limit_o       (replay_limit),
      .unacked_o            (unacked),
      .table_count_o        (table_count),
      .replays_no_progress_o(replays_no_progress),
      .credit_left_o        (credit_left),
      .next_seq_o           (next_seq),
      .oldest_seq_o         (oldest_seq),
      .events_o             (sender_events)
  );

  // CHOSEN FRAMES
  // The checker sees start words as the sender chooses them, not at the port.
  // The output queue between the two only delays words in order, and watching
  // at the port would need invariants of the queue contents as well.
  logic                 chosen;
  logic [WordWidth-1:0] chosen_word;

  assign chosen      = u_sender.take_frame;
  assign chosen_word = u_sender.frame_start;

  // PROPERTIES
  mo_link_fv_replay_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .session_i    (session_start),
      .flush_i      (link_down),
      .session_afc_i(session_afc),
      .watch_i      (watch_i),
      .wr_i         (buf_wr),
      .wr_addr_i    (buf_wr_addr),
      .push_valid_i (push_valid),
      .push_ready_i (push_ready),
      .push_addr_i  (push_addr),
      .push_bytes_i (push_bytes),
      .free_valid_i (free_valid),
      .free_words_i (free_words),
      .rd_i         (buf_rd),
      .rd_addr_i    (buf_rd_addr),
      .rx_ctrl_i    (rx_ctrl_i),
      .phy_data_i   (chosen_word),
      .phy_ctrl_i   (1'b1),
      .phy_valid_i  (chosen),
      .phy_ready_i  (1'b1)
  );

  // INVARIANTS
  // These tie the checker's counts and watched word to the framer's ring and
  // the sender's frame table, so the induction starts only from states that
  // reset can reach. The ring holds, from its oldest word, the frames held by
  // the sender (the one being freed first), the frame waiting to be pushed and
  // the open frame.
  localparam int unsigned IdxWidth = $clog2(Cfg.TableDepth);
  // Sums are kept wide, so no state can pass for a reachable one by wrapping.
  localparam int unsigned UsedWidth = 16;

  typedef logic [BufAddrWidth-1:0] addr_t;
  typedef logic [UsedWidth-1:0] used_t;
  typedef logic [IdxWidth-1:0] idx_t;

  logic                              live;
  logic                              active;  // live, or the cycle of the link down
  seq_t                              first_held;  // oldest frame the framer still holds
  used_t                             held_words;
  used_t                             push_words;
  addr_t                             base;  // oldest word in use
  used_t                             offset;  // of the watched word from the base
  addr_t        [Cfg.TableDepth-1:0] entry_addr;
  frame_words_t [Cfg.TableDepth-1:0] entry_words;
  logic         [Cfg.TableDepth-1:0] entry_held;

  assign live = state == LinkUp || (state == LinkInit && !session_start);
  assign active = live || link_down;
  assign first_held = u_sender.free_q - seq_t'(u_sender.free_valid_q);
  assign push_words = u_framer.push_valid_q ? used_t'(frame_words(u_framer.push_bytes_q)) : '0;
  assign base = u_framer.wr_ptr_q - addr_t'(u_framer.used_q);
  assign offset = used_t'(addr_t'(watch_i - base));

  for (genvar i = 0; i < Cfg.TableDepth; i++) begin : gen_entry
    assign entry_addr[i] = u_sender.table_q[i].addr;
    assign entry_words[i] = frame_words(u_sender.table_q[i].bytes);
    assign entry_held[i]  = 8'(idx_t'(idx_t'(i) - first_held[IdxWidth-1:0]))
                          < 8'(u_sender.count_q) + 8'(u_sender.free_valid_q);
  end

  always_comb begin
    held_words = '0;
    for (int i = 0; i < Cfg.TableDepth; i++) begin
      if (entry_held[i]) begin
        held_words = held_words + used_t'(entry_words[i]);
      end
    end
  end

  // Start address of the frame with the given number, from the oldest one held
  function automatic addr_t frame_start(input seq_t number);
    addr_t addr;
    addr = base;
    for (int j = 0; j < Cfg.TableDepth; j++) begin
      if (8'(j) < 8'(number - first_held)) begin
        addr = addr + addr_t'(entry_words[idx_t'(first_held+seq_t'(j))]);
      end
    end
    return addr;
  endfunction

  idx_t  cur_idx;
  idx_t  look_idx;
  addr_t cur_start;

  assign cur_idx   = u_sender.cur_seq_q[IdxWidth-1:0];
  assign look_idx  = u_sender.look_ptr_q[IdxWidth-1:0];
  assign cur_start = entry_addr[cur_idx];

  // Frames between their choice and the end word leaving the output queue. The
  // word kinds of the sender's stages are control (0), start (1), payload (2)
  // and end (3). The queue keeps its head in an output register and the rest in
  // a ring of three.
  localparam int unsigned RingDepth = 3;
  localparam int unsigned Stages = RingDepth + 3;

  typedef struct packed {
    logic [WordWidth-1:0] word;
    logic                 ctrl;
    logic                 frame_end;
  } queue_word_t;

  logic                        head_valid;
  queue_word_t                 head;
  queue_word_t [RingDepth-1:0] ring;
  logic        [          1:0] ring_rd;
  logic        [          1:0] ring_wr;
  logic        [          2:0] ring_count;
  logic        [          2:0] queue_count;
  queue_word_t [RingDepth-1:0] ring_in_order;
  logic        [          2:0] open_frames;
  logic        [   Stages-1:0] stage_valid;  // oldest first: head, ring, stage C, stage B
  logic        [   Stages-1:0] stage_start;
  logic        [   Stages-1:0] stage_end;
  logic                        order_ok;

  assign head_valid  = u_sender.u_out_queue.out_valid_q;
  assign head        = u_sender.u_out_queue.gen_output_stage.out_data_q;
  assign ring_rd     = u_sender.u_out_queue.gen_output_stage.gen_ring.rd_ptr_q;
  assign ring_wr     = u_sender.u_out_queue.gen_output_stage.gen_ring.wr_ptr_q;
  assign ring_count  = u_sender.u_out_queue.gen_output_stage.gen_ring.ring_count_q;
  assign queue_count = u_sender.u_out_queue.count_q;

  for (genvar k = 0; k < RingDepth; k++) begin : gen_ring
    logic [2:0] index;

    assign ring[k] = u_sender.u_out_queue.gen_output_stage.gen_ring.ring_q[k];
    assign index = 3'(ring_rd) + 3'(k);
    assign ring_in_order[k] = ring[(index>=3'(RingDepth))?index-3'(RingDepth) : index];
  end

  always_comb begin
    stage_valid[0] = head_valid;
    stage_start[0] = head.ctrl && head.word[TypeLsb+:8] == TypeStart;
    stage_end[0]   = head.frame_end;
    for (int k = 0; k < RingDepth; k++) begin
      stage_valid[k+1] = 3'(k) < ring_count;
      stage_start[k+1] = ring_in_order[k].ctrl && ring_in_order[k].word[TypeLsb+:8] == TypeStart;
      stage_end[k+1]   = ring_in_order[k].frame_end;
    end
    stage_valid[Stages-2] = u_sender.c_valid_q;
    stage_start[Stages-2] = u_sender.c_kind_q == 2'd1;
    stage_end[Stages-2]   = u_sender.c_kind_q == 2'd3;
    stage_valid[Stages-1] = u_sender.b_valid_q;
    stage_start[Stages-1] = u_sender.b_kind_q == 2'd1;
    stage_end[Stages-1]   = u_sender.b_kind_q == 2'd3;
  end

  // Two end words always have a start word between them, and the frame being
  // read has its start word after the last end word.
  always_comb begin
    logic after_end;
    after_end   = 1'b0;
    order_ok    = 1'b1;
    open_frames = 3'(u_sender.in_frame_q);
    for (int k = 0; k < Stages; k++) begin
      if (stage_valid[k] && stage_end[k]) begin
        if (after_end) begin
          order_ok = 1'b0;
        end
        after_end = 1'b1;
        open_frames += 3'd1;
      end else if (stage_valid[k] && stage_start[k]) begin
        after_end = 1'b0;
      end
    end
    if (u_sender.in_frame_q && after_end) begin
      order_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      open_count : assert (3'(u_sender.frames_open_q) == open_frames);
      stage_order : assert (order_ok);
      if (u_sender.b_valid_q && u_sender.b_kind_q != 2'd2) begin
        stage_b_word :
        assert ((u_sender.b_kind_q == 2'd1) == (u_sender.b_word_q[TypeLsb+:8] == TypeStart));
      end
      if (u_sender.c_valid_q && u_sender.c_kind_q != 2'd2 && u_sender.c_kind_q != 2'd3) begin
        stage_c_word :
        assert ((u_sender.c_kind_q == 2'd1) == (u_sender.c_word_q[TypeLsb+:8] == TypeStart));
      end
      stage_room : assert (queue_count + 3'(u_sender.b_valid_q) + 3'(u_sender.c_valid_q) <= 3'd4);
      queue_shape :
      assert (ring_count <= 3'(RingDepth) && ring_rd < 2'(RingDepth) && ring_wr < 2'(RingDepth)
              && 3'(ring_wr) == ((3'(ring_rd) + ring_count >= 3'(RingDepth))
                                 ? 3'(ring_rd) + ring_count - 3'(RingDepth)
                                 : 3'(ring_rd) + ring_count)
              && queue_count == 3'(head_valid) + ring_count && (head_valid || ring_count == '0));
      live_match : assert (u_check.live_q == active);
      counts_match :
      assert (u_check.push_count_q == u_sender.push_seq_q
              && u_check.sent_count_q == u_sender.next_new_q
              && u_sender.free_q == u_check.free_count_q + seq_t'(u_sender.free_valid_q));
      acked_cover :
      assert (8'(u_sender.ack_q - u_check.free_count_q) <= 8'(u_check.acked_q)
              && 8'(u_check.acked_q) <= 8'(u_check.sent_count_q - u_check.free_count_q));
      if (u_sender.rx_afc_q && 8'(u_sender.rx_seq_next_q - u_check.free_count_q)
          <= 8'(u_sender.next_new_q - u_check.free_count_q)) begin
        pending_cover :
        assert (8'(u_sender.rx_seq_next_q - u_check.free_count_q) <= 8'(u_check.acked_q));
      end

      // Sender table
      table_range :
      assert (u_sender.count_q <= 8'(Cfg.TableDepth) && u_sender.unacked_q <= u_sender.count_q
              && u_sender.count_q == 8'(u_sender.push_seq_q - u_sender.free_q)
              && u_sender.unacked_q == 8'(u_sender.next_new_q - u_sender.ack_q)
              && 8'(u_sender.ack_q - u_sender.free_q) <= 8'(u_sender.next_new_q - u_sender.free_q)
              && 8'(u_sender.next_new_q - u_sender.free_q) <= u_sender.count_q);
      one_received : assert (!(u_sender.rx_afc_q && u_sender.rx_nac_q));
      copies :
      assert (u_sender.next_new_less_q == u_sender.next_new_q - 1'b1
              && u_sender.ack_less_q == u_sender.ack_q - 1'b1
              && u_sender.rx_seq_next_q == u_sender.rx_seq_q + 1'b1);
      if (u_sender.free_valid_q) begin
        free_pending :
        assert (u_sender.free_words_q == entry_words[first_held[IdxWidth-1:0]]
                && u_sender.count_q < 8'(Cfg.TableDepth));
      end
      if (u_sender.replay_active_q) begin
        replay_sent :
        assert (8'(u_sender.replay_ptr_q - u_sender.free_q) < 8'(u_sender.next_new_q - u_sender.free_q));
      end
      if (u_sender.look_exists_q) begin
        look_held :
        assert (8'(u_sender.look_ptr_q - u_sender.free_q) < u_sender.count_q
                && u_sender.look_q == u_sender.table_q[look_idx]
                && u_sender.look_words_q == frame_words(
            u_sender.look_q.bytes
        ));
      end
      if (u_sender.in_frame_q) begin
        frame_read :
        assert (32'(addr_t'(u_sender.cur_addr_q - cur_start)) + 32'(u_sender.cur_left_q)
                == 32'(entry_words[cur_idx]));
        if (active) begin
          frame_in_table : assert (8'(u_sender.cur_seq_q - u_sender.free_q) < u_sender.count_q);
        end
      end

      // Framer ring
      if (active) begin
        ring_used :
        assert (u_framer.used_q == held_words + push_words + used_t'(u_framer.frame_words_q));
        if (u_framer.push_valid_q) begin
          push_place :
          assert (u_framer.push_addr_q == base + addr_t'(held_words)
                  && u_framer.push_bytes_q != '0 && u_framer.push_bytes_q <= cfg_i.max_payload);
        end
        if (u_framer.frame_words_q != '0) begin
          open_place : assert (u_framer.frame_addr_q == base + addr_t'(held_words + push_words));
        end
      end else if (!link_down) begin
        ring_empty :
        assert (u_framer.used_q == '0 && !u_framer.push_valid_q && u_framer.frame_words_q == '0);
        table_empty :
        assert (u_sender.push_seq_q == '0 && u_sender.next_new_q == '0 && u_sender.ack_q == '0
                && u_sender.free_q == '0 && !u_sender.free_valid_q && !u_sender.look_exists_q);
      end
      if (state != LinkUp && !link_down) begin
        packet_dropped : assert (!u_framer.in_packet_q || u_framer.discard_q);
      end
      if (u_framer.discard_q) begin
        discard_in_packet : assert (u_framer.in_packet_q);
      end
      ring_size : assert (u_framer.used_q <= used_t'(Cfg.BufWords));
      if (state != LinkDown) begin
        close_index : assert (u_framer.close_index_q == cfg_i.max_payload[8:3] - 1'b1);
      end
      if (active) begin
        open_size : assert (u_framer.frame_words_q <= u_framer.close_index_q);
      end

      // Watched word
      if (u_check.gen_word[0].held) begin
        watched_held :
        assert (active && offset < held_words
                && 8'(u_check.frame_q[0] - u_check.free_count_q)
                   < 8'(u_check.push_count_q - u_check.free_count_q)
                && 32'(addr_t'(watch_i - entry_addr[u_check.frame_q[0][IdxWidth-1:0]]))
                   < 32'(entry_words[u_check.frame_q[0][IdxWidth-1:0]])
                && u_check.size_q[0] == entry_words[u_check.frame_q[0][IdxWidth-1:0]]);
      end
      if (u_check.gen_word[0].unpushed) begin
        watched_written : assert (active && offset >= held_words && offset < u_framer.used_q);
      end
      if (!u_check.gen_word[0].held && !u_check.gen_word[0].unpushed && active) begin
        watched_free : assert (offset >= u_framer.used_q);
      end
      if (u_sender.in_frame_q && 32'(addr_t'(watch_i - u_sender.cur_addr_q))
          < 32'(u_sender.cur_left_q)) begin
        watched_read : assert (u_check.gen_word[0].held || u_check.gen_word[0].released);
      end
    end
  end

  for (genvar i = 0; i < Cfg.TableDepth; i++) begin : gen_held
    always_comb begin
      if (rst_ni && active && entry_held[i]) begin
        held_place :
        assert (u_sender.table_q[i].bytes != '0 && u_sender.table_q[i].bytes <= cfg_i.max_payload
                && entry_addr[i] == frame_start(
            first_held + seq_t'(idx_t'(idx_t'(i) - first_held[IdxWidth-1:0]))
        ));
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_held : cover (u_check.gen_word[0].held);
      cover_freed : cover (u_check.gen_word[0].freed);
      cover_rewritten :
      cover (u_check.gen_word[0].written && !u_check.write_bad[0] && u_check.size_q[0] != '0);
      cover_released_read :
      cover (buf_rd && buf_rd_addr == watch_i && u_check.gen_word[0].released);
    end
  end

endmodule
