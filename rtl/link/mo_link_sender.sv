// Sender that owns the PHY transmit port, the frame table, credit and replay.
module mo_link_sender
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and link state
    // Only the replay timer and the replay limit are read here.
    // verilator lint_off UNUSEDSIGNAL
    input link_cfg_t   cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input link_state_e state_i,
    input logic        session_i,
    input logic        flush_i,
    input logic        session_afc_i,

    // Closed frames from the framer
    input  logic                      push_valid_i,
    output logic                      push_ready_o,
    input  logic   [BufAddrWidth-1:0] push_addr_i,
    input  bytes_t                    push_bytes_i,
    input  logic                      push_first_i,
    input  logic                      push_last_i,

    // Acknowledged frames back to the framer
    output logic         free_valid_o,
    output frame_words_t free_words_o,

    // Replay buffer reads
    output logic                    buf_rd_o,
    output logic [BufAddrWidth-1:0] buf_rd_addr_o,
    input  logic [   WordWidth-1:0] buf_rd_data_i,

    // Control words in and out
    // INIT fields of a received word belong to the link control.
    // verilator lint_off UNUSEDSIGNAL
    input  rx_ctrl_t  rx_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  ctrl_req_t ctrl_req_i,
    output logic      init_sent_o,
    output logic      nac_sent_o,
    output logic      afc_sent_o,

    // PHY transmit
    output logic [WordWidth-1:0] phy_data_o,
    output logic                 phy_ctrl_o,
    output logic                 phy_valid_o,
    input  logic                 phy_ready_i,

    // Status
    output logic          busy_o,
    output logic          protocol_error_o,
    output logic          replay_limit_o,
    output logic    [7:0] unacked_o,
    output logic    [7:0] table_count_o,
    output logic    [3:0] replays_no_progress_o,
    output credit_t       credit_left_o,
    output seq_t          next_seq_o,
    output seq_t          oldest_seq_o,

    output link_events_t events_o
);

  localparam int unsigned IdxWidth = $clog2(Cfg.TableDepth);
  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] TableFull = CountWidth'(Cfg.TableDepth);
  localparam logic [BufAddrWidth-1:0] LastAddr = BufAddrWidth'(Cfg.BufWords - 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  // CRC-32 state after the initial value has passed one word
  localparam logic [31:0] Crc32StartState = crc32_state_terms(Crc32Init);

  typedef logic [BufAddrWidth-1:0] addr_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    addr_t  addr;
    bytes_t bytes;
    logic   first;
    logic   last;
  } entry_t;

  typedef enum logic [1:0] {
    WordCtrl,
    WordStart,
    WordPayload,
    WordEnd
  } word_kind_e;

  typedef struct packed {
    logic [WordWidth-1:0] word;
    logic                 ctrl;
    logic                 frame_end;
  } queue_word_t;

  // FRAME TABLE
  entry_t table_q                                             [Cfg.TableDepth];
  seq_t   push_seq_q;  // number of the next frame pushed
  seq_t   next_new_q;  // next new frame to send
  seq_t   ack_q;  // oldest unacknowledged frame
  seq_t   free_q;  // oldest frame still held
  seq_t   push_seq_less_q;  // push_seq_q - 1
  count_t count_q;  // entries until the free walk passes them
  count_t held_q;  // pushed and not acknowledged
  count_t unacked_q;
  logic   push;
  logic   free_go;
  seq_t   push_seq_d;
  seq_t   next_new_d;
  seq_t   ack_d;
  seq_t   free_d;

  assign push_ready_o = (count_q != TableFull);
  assign push = push_valid_i && push_ready_o;

  always_ff @(posedge clk_i) begin
    if (push) begin
      table_q[push_seq_q[IdxWidth-1:0]] <= '{
          addr: push_addr_i,
          bytes: push_bytes_i,
          first: push_first_i,
          last: push_last_i
      };
    end
  end

  // SESSION FLAGS AND CREDIT
  logic    afc_seen_q;
  credit_t limit_q;
  credit_t charged_q;
  credit_t credit_left_q;

  // NEXT FRAME LOOKUP
  // The entry to send next is read a cycle ahead. It is used only while its pointer
  // still matches, and every pick is at least three cycles after the previous one.
  logic    replay_active_q;
  seq_t    replay_ptr_q;
  seq_t    replay_origin_q;
  seq_t    select_ptr;
  entry_t  select_entry;
  entry_t  look_q;
  seq_t    look_ptr_q;
  logic    look_replay_q;
  logic    look_exists_q;
  frame_words_t look_words_q;
  credit_t look_charge_q;
  logic    look_fresh;

  assign select_ptr   = replay_active_q ? replay_ptr_q : next_new_q;
  assign select_entry = table_q[select_ptr[IdxWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_ptr_q    <= '0;
      look_replay_q <= 1'b0;
      look_exists_q <= 1'b0;
    end else begin
      look_ptr_q    <= select_ptr;
      look_replay_q <= replay_active_q;
      look_exists_q <= (select_ptr != push_seq_q) && !flush_i && !session_i;
    end
  end

  always_ff @(posedge clk_i) begin
    look_q        <= select_entry;
    look_words_q  <= frame_words(select_entry.bytes);
    look_charge_q <= frame_charge(select_entry.bytes);
  end

  always_comb begin
    if (look_replay_q) begin
      look_fresh = look_exists_q && replay_active_q && (look_ptr_q == replay_ptr_q);
    end else begin
      look_fresh = look_exists_q && !replay_active_q && (look_ptr_q == next_new_q);
    end
  end

  // ISSUE SLOTS
  // Words in flight to the output queue are counted against its room, so a read
  // is only issued when its word has a place whatever the PHY does.
  logic                             b_valid_q;
  word_kind_e                       b_kind_q;
  logic       [      WordWidth-1:0] b_word_q;
  logic                             c_valid_q;
  word_kind_e                       c_kind_q;
  logic       [      WordWidth-1:0] c_word_q;
  logic       [               31:0] c_terms_q;
  logic       [QueueCountWidth-1:0] queue_count;
  logic                             slot;

  assign slot = (QueueCountWidth'(queue_count) + QueueCountWidth'(b_valid_q)
                 + QueueCountWidth'(c_valid_q)) < QueueCountWidth'(QueueDepth);

  // WORD CHOICE
  logic         in_frame_q;
  addr_t        cur_addr_q;
  frame_words_t cur_left_q;
  seq_t         cur_seq_q;
  logic         init_taken_q;
  logic         nac_taken_q;
  logic         afc_taken_q;
  logic         boundary;
  logic         init_wanted;
  logic         nac_wanted;
  logic         afc_wanted;
  logic         take_init;
  logic         take_nac;
  logic         take_afc;
  logic         take_replay;
  logic         take_new;
  logic         take_frame;
  logic         issue_payload;
  logic         issue_end;
  logic         link_up;

  assign link_up = (state_i == LinkUp);
  assign boundary = !in_frame_q && slot;

  // A request taken in one cycle is still raised in the next.
  assign init_wanted = ctrl_req_i.init && state_i == LinkInit && !init_taken_q;
  assign nac_wanted = ctrl_req_i.nac && link_up && !nac_taken_q;
  assign afc_wanted = ctrl_req_i.afc && state_i != LinkDown && !afc_taken_q;

  always_comb begin
    take_init   = 1'b0;
    take_nac    = 1'b0;
    take_afc    = 1'b0;
    take_replay = 1'b0;
    take_new    = 1'b0;
    if (boundary) begin
      if (init_wanted) begin
        take_init = 1'b1;
      end else if (nac_wanted) begin
        take_nac = 1'b1;
      end else if (afc_wanted) begin
        take_afc = 1'b1;
      end else if (replay_active_q) begin
        take_replay = link_up && look_fresh;
      end else begin
        take_new = link_up && afc_seen_q && look_fresh && (look_charge_q <= credit_left_q);
      end
    end
  end

  assign take_frame = take_replay || take_new;
  assign issue_payload = in_frame_q && slot && (cur_left_q != '0);
  assign issue_end = in_frame_q && slot && (cur_left_q == '0);

  assign init_sent_o = take_init;
  assign nac_sent_o = take_nac;
  assign afc_sent_o = take_afc;

  assign buf_rd_o = issue_payload;
  assign buf_rd_addr_o = cur_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      cur_left_q   <= '0;
      init_taken_q <= 1'b0;
      nac_taken_q  <= 1'b0;
      afc_taken_q  <= 1'b0;
    end else begin
      init_taken_q <= take_init;
      nac_taken_q  <= take_nac;
      afc_taken_q  <= take_afc;
      if (take_frame) begin
        in_frame_q <= 1'b1;
        cur_left_q <= look_words_q;
      end else if (issue_payload) begin
        cur_left_q <= cur_left_q - 1'b1;
      end else if (issue_end) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_frame) begin
      cur_addr_q <= look_q.addr;
      cur_seq_q  <= look_ptr_q;
    end else if (issue_payload) begin
      cur_addr_q <= (cur_addr_q == LastAddr) ? '0 : cur_addr_q + 1'b1;
    end
  end

  // WORD PIPELINE
  // Stage B holds a chosen word or waits for the replay buffer. Stage C holds the
  // word with its CRC-32 data terms, so the CRC feedback has only the state terms.
  logic        [WordWidth-1:0] ctrl_body;
  logic        [WordWidth-1:0] frame_start;
  logic        [WordWidth-1:0] b_data;
  logic        [         31:0] crc_q;
  queue_word_t                 queue_in;
  queue_word_t                 queue_out;
  logic                        queue_ready;
  logic                        queue_pop;

  always_comb begin
    if (init_wanted) begin
      ctrl_body =
          init_body(ctrl_req_i.buf_size, ctrl_req_i.heard, ctrl_req_i.phase, ctrl_req_i.echo);
    end else if (nac_wanted) begin
      ctrl_body = nac_body(ctrl_req_i.nac_seq);
    end else begin
      ctrl_body = afc_body(ctrl_req_i.afc_seq, ctrl_req_i.afc_limit, ctrl_req_i.echo);
    end
  end

  start_fields_t start_fields;

  always_comb begin
    start_fields.seq   = look_ptr_q;
    start_fields.bytes = look_q.bytes;
    start_fields.first = look_q.first;
    start_fields.last  = look_q.last;
  end

  assign frame_start = start_word(start_fields);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_kind_q  <= WordCtrl;
      c_valid_q <= 1'b0;
      c_kind_q  <= WordCtrl;
    end else begin
      b_valid_q <= take_init || take_nac || take_afc || take_frame || issue_payload || issue_end;
      if (take_frame) begin
        b_kind_q <= WordStart;
      end else if (issue_payload) begin
        b_kind_q <= WordPayload;
      end else if (issue_end) begin
        b_kind_q <= WordEnd;
      end else begin
        b_kind_q <= WordCtrl;
      end
      c_valid_q <= b_valid_q;
      c_kind_q  <= b_kind_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_word_q <= take_frame ? frame_start : ctrl_body;
  end

  assign b_data = (b_kind_q == WordPayload) ? buf_rd_data_i : b_word_q;

  always_ff @(posedge clk_i) begin
    c_word_q  <= (b_kind_q == WordCtrl) ? seal_ctrl(b_word_q) : b_data;
    c_terms_q <= crc32_data_terms(b_data);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= Crc32Init;
    end else if (c_valid_q && c_kind_q == WordStart) begin
      crc_q <= Crc32StartState ^ c_terms_q;
    end else if (c_valid_q && c_kind_q == WordPayload) begin
      crc_q <= crc32_state_terms(crc_q) ^ c_terms_q;
    end
  end

  always_comb begin
    queue_in.word = (c_kind_q == WordEnd) ? end_word(crc_q) : c_word_q;
    queue_in.ctrl = (c_kind_q != WordPayload);
    queue_in.frame_end = (c_kind_q == WordEnd);
  end

  // OUTPUT QUEUE
  mo_fifo #(
      .data_t(queue_word_t),
      .Depth (QueueDepth)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (c_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(phy_valid_o),
      .out_ready_i(phy_ready_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign phy_data_o = queue_out.word;
  assign phy_ctrl_o = queue_out.ctrl;
  assign queue_pop  = phy_valid_o && phy_ready_i;

  // FRAMES ON THE PORT
  logic [1:0] frames_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_open_q <= '0;
    end else if (take_frame && !(queue_pop && queue_out.frame_end)) begin
      frames_open_q <= frames_open_q + 1'b1;
    end else if (!take_frame && queue_pop && queue_out.frame_end) begin
      frames_open_q <= frames_open_q - 1'b1;
    end
  end

  assign busy_o = (frames_open_q != '0);

  // RECEIVED AFC AND NAC
  // Received words are registered first, and each is checked against the pointers
  // of its own cycle, one word per cycle in arrival order.
  logic    rx_afc_q;
  logic    rx_nac_q;
  seq_t    rx_seq_q;
  seq_t    rx_seq_next_q;  // rx_seq_q + 1
  credit_t rx_limit_q;
  seq_t    ack_less_q;  // ack_q - 1
  seq_t    next_new_less_q;  // next_new_q - 1
  count_t  afc_offset;
  count_t  nac_offset;
  credit_t limit_step;
  logic    afc_window_ok;
  logic    limit_back;
  logic    afc_ok;
  logic    afc_frees;
  logic    nac_ok;
  logic    nac_replay;
  logic    protocol_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_afc_q <= 1'b0;
      rx_nac_q <= 1'b0;
    end else begin
      rx_afc_q <= rx_ctrl_i.afc && session_afc_i && !flush_i && !session_i;
      rx_nac_q <= rx_ctrl_i.nac && link_up && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rx_seq_q      <= rx_ctrl_i.seq;
    rx_seq_next_q <= rx_ctrl_i.seq + 1'b1;
    rx_limit_q    <= rx_ctrl_i.limit;
  end

  // An AFC names from the oldest unacknowledged frame less one to the newest sent.
  assign afc_offset = count_t'(rx_seq_q - ack_less_q);
  assign afc_window_ok = (afc_offset <= unacked_q);
  assign limit_step = rx_limit_q - limit_q;
  assign limit_back = afc_seen_q && limit_step[CreditWidth-1];
  assign afc_ok = rx_afc_q && afc_window_ok && !limit_back && !flush_i && !session_i;
  assign afc_frees = afc_ok && (rx_seq_q != ack_less_q);

  // A NAC names from the oldest unacknowledged frame to the next new one. The next
  // new one asks for nothing, and the frame the running replay started from is a
  // resend for a replay already under way.
  assign nac_offset = count_t'(rx_seq_q - ack_q);
  assign nac_ok = rx_nac_q && (nac_offset <= unacked_q) && !flush_i;
  assign nac_replay = nac_ok && (rx_seq_q != next_new_q)
      && !(replay_active_q && rx_seq_q == replay_origin_q);

  assign protocol_error = link_up && ((rx_afc_q && !(afc_window_ok && !limit_back))
                                      || (rx_nac_q && !(nac_offset <= unacked_q)));

  // REPLAY TIMER
  timer_t                  timer_q;
  timer_t                  timer_reload;
  logic                    timer_running;
  logic                    timer_expired;
  logic                    replay_due;
  seq_t                    replay_from;
  logic                    limit_hit_q;
  logic   [LimitWidth-1:0] no_progress_q;
  logic   [LimitWidth-1:0] limit_value;
  logic                    replay_start;
  logic                    replay_refused;

  assign timer_reload = (cfg_i.replay_timer == '0) ? timer_t'(1) : cfg_i.replay_timer;
  assign limit_value = (cfg_i.replay_limit == '0) ? LimitWidth'(1) : cfg_i.replay_limit;
  assign timer_running = link_up && (unacked_q != '0);
  assign timer_expired = timer_running && (timer_q == timer_t'(1)) && !afc_frees;

  // A NAC and the timer in the same cycle give one replay, from the NAC.
  assign replay_due = (nac_replay || timer_expired) && !limit_hit_q;
  assign replay_from = nac_replay ? rx_seq_q : ack_q;
  assign replay_start = replay_due && (no_progress_q < limit_value);
  assign replay_refused = replay_due && !(no_progress_q < limit_value);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= ReplayTimerReset;
    end else if (!timer_running || afc_frees || timer_expired || replay_start) begin
      timer_q <= timer_reload;
    end else begin
      timer_q <= timer_q - 1'b1;
    end
  end

  // POINTERS AND REPLAY STATE
  // Every count and pointer moves by one or takes a value formed from registers,
  // so the late picks and acknowledgments only select.
  logic   replay_active_d;
  seq_t   replay_ptr_d;
  logic   replay_behind;
  count_t count_d;
  count_t unacked_d;
  count_t unacked_after_afc;
  count_t held_d;
  count_t held_after_afc;

  assign push_seq_d = push_seq_q + seq_t'(push);
  assign next_new_d = take_new ? next_new_q + 1'b1 : next_new_q;
  assign ack_d = afc_frees ? rx_seq_next_q : ack_q;
  assign free_d = free_go ? free_q + 1'b1 : free_q;

  // A frame is held while it is looked up or read, because once freed the framer
  // could write over words still to be sent.
  assign free_go = (free_q != ack_q) && (free_q != look_ptr_q)
      && !(in_frame_q && cur_seq_q == free_q);

  always_comb begin
    if (push && !free_go) begin
      count_d = count_q + 1'b1;
    end else if (!push && free_go) begin
      count_d = count_q - 1'b1;
    end else begin
      count_d = count_q;
    end
  end

  assign unacked_after_afc = take_new ? count_t'(next_new_q - rx_seq_q)
                                      : count_t'(next_new_less_q - rx_seq_q);

  always_comb begin
    if (afc_frees) begin
      unacked_d = unacked_after_afc;
    end else if (take_new) begin
      unacked_d = unacked_q + 1'b1;
    end else begin
      unacked_d = unacked_q;
    end
  end

  assign held_after_afc = push ? count_t'(push_seq_q - rx_seq_q)
                               : count_t'(push_seq_less_q - rx_seq_q);

  always_comb begin
    if (afc_frees) begin
      held_d = held_after_afc;
    end else if (push) begin
      held_d = held_q + 1'b1;
    end else begin
      held_d = held_q;
    end
  end

  // An AFC that overtook the replay moves it on to the oldest unacknowledged frame.
  assign replay_behind = count_t'(replay_ptr_q - ack_q) > unacked_q;

  always_comb begin
    replay_ptr_d = replay_ptr_q;
    replay_active_d = replay_active_q;
    if (replay_start) begin
      replay_ptr_d = replay_from;
      replay_active_d = 1'b1;
    end else if (take_replay) begin
      replay_ptr_d = look_ptr_q + 1'b1;
      replay_active_d = (look_ptr_q != next_new_less_q);
    end else if (replay_active_q && replay_behind) begin
      replay_ptr_d = ack_q;
      replay_active_d = (ack_q != next_new_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q      <= '0;
      push_seq_less_q <= '1;
      next_new_q      <= '0;
      next_new_less_q <= '1;
      ack_q           <= '0;
      ack_less_q      <= '1;
      free_q          <= '0;
      count_q         <= '0;
      held_q          <= '0;
      unacked_q       <= '0;
      replay_active_q <= 1'b0;
      replay_ptr_q    <= '0;
      replay_origin_q <= '0;
      no_progress_q   <= '0;
      limit_hit_q     <= 1'b0;
    end else if (flush_i || session_i) begin
      push_seq_q      <= '0;
      push_seq_less_q <= '1;
      next_new_q      <= '0;
      next_new_less_q <= '1;
      ack_q           <= '0;
      ack_less_q      <= '1;
      free_q          <= '0;
      count_q         <= '0;
      held_q          <= '0;
      unacked_q       <= '0;
      replay_active_q <= 1'b0;
      replay_ptr_q    <= '0;
      replay_origin_q <= '0;
      no_progress_q   <= '0;
      limit_hit_q     <= 1'b0;
    end else begin
      push_seq_q      <= push_seq_d;
      next_new_q      <= next_new_d;
      ack_q           <= ack_d;
      free_q          <= free_d;
      count_q         <= count_d;
      held_q          <= held_d;
      unacked_q       <= unacked_d;
      replay_active_q <= replay_active_d;
      replay_ptr_q    <= replay_ptr_d;
      if (push) begin
        push_seq_less_q <= push_seq_q;
      end
      if (take_new) begin
        next_new_less_q <= next_new_q;
      end
      if (afc_frees) begin
        ack_less_q <= rx_seq_q;
      end
      if (replay_start) begin
        replay_origin_q <= replay_from;
      end
      if (afc_frees) begin
        no_progress_q <= '0;
      end else if (replay_start) begin
        no_progress_q <= no_progress_q + 1'b1;
      end
      if (replay_refused) begin
        limit_hit_q <= 1'b1;
      end
    end
  end

  // FREEING
  logic         free_valid_q;
  frame_words_t free_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= free_go && !flush_i && !session_i;
    end
  end

  always_ff @(posedge clk_i) begin
    free_words_q <= frame_words(table_q[free_q[IdxWidth-1:0]].bytes);
  end

  assign free_valid_o = free_valid_q;
  assign free_words_o = free_words_q;

  // CREDIT
  // The credit left trails the limit and the charge by a cycle. A limit only rises
  // within a session, and a pick comes three cycles or more after the last charge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      afc_seen_q    <= 1'b0;
      limit_q       <= '0;
      charged_q     <= '0;
      credit_left_q <= '0;
    end else if (flush_i || session_i) begin
      afc_seen_q    <= 1'b0;
      limit_q       <= '0;
      charged_q     <= '0;
      credit_left_q <= '0;
    end else begin
      if (afc_ok) begin
        afc_seen_q <= 1'b1;
        limit_q    <= rx_limit_q;
      end
      if (take_new) begin
        charged_q <= charged_q + look_charge_q;
      end
      credit_left_q <= limit_q - charged_q;
    end
  end

  // STATUS AND EVENTS
  logic protocol_error_q;
  logic replay_limit_q;
  link_events_t events_q;
  logic [6:0] discard_frames;

  // A descriptor still offered at link down belongs to a frame already taken
  // from the upper stream, so it is counted with the table.
  assign discard_frames = held_q[6:0] + 7'(push_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      protocol_error_q <= 1'b0;
      replay_limit_q   <= 1'b0;
      events_q         <= '0;
    end else begin
      protocol_error_q           <= protocol_error;
      replay_limit_q             <= replay_refused;
      events_q                   <= '0;
      events_q.frame_sent        <= take_new;
      events_q.frame_replayed    <= take_replay;
      events_q.replay_start      <= replay_start;
      events_q.nac_sent          <= take_nac;
      events_q.afc_sent          <= take_afc;
      events_q.protocol_error    <= protocol_error;
      events_q.tx_discard_frames <= flush_i ? discard_frames : '0;
    end
  end

  assign protocol_error_o      = protocol_error_q;
  assign replay_limit_o        = replay_limit_q;
  assign events_o              = events_q;
  assign unacked_o             = unacked_q;
  assign table_count_o         = held_q;
  assign replays_no_progress_o = no_progress_q;
  assign credit_left_o         = credit_left_q;
  assign next_seq_o            = next_new_q;
  assign oldest_seq_o          = ack_q;

  // Table depths that divide the sequence space keep an entry's index in its number.
  if (Cfg.TableDepth > 64 || Cfg.TableDepth < 2 || (Cfg.TableDepth & (Cfg.TableDepth - 1)) != 0)
  begin : gen_bad_depth
    $error("mo_link_sender: TableDepth must be a power of two from 2 to 64");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  push_stable_a :
  assert property (push_valid_i && !push_ready_o && !flush_i |=> push_valid_i && $stable(
      {push_addr_i, push_bytes_i, push_first_i, push_last_i}
  ));
  phy_stable_a :
  assert property (phy_valid_o && !phy_ready_i |=> phy_valid_o && $stable(
      {phy_data_o, phy_ctrl_o}
  ));
  queue_room_a :
  assert property (c_valid_q |-> queue_ready);
  one_take_a :
  assert property ($onehot0({take_init, take_nac, take_afc, take_replay, take_new}));
  init_taken_once_a :
  assert property (take_init |=> !take_init);
  nac_taken_once_a :
  assert property (take_nac |=> !take_nac);
  afc_taken_once_a :
  assert property (take_afc |=> !take_afc);

  // Frame table
  count_range_a :
  assert property (count_q <= TableFull);
  unacked_in_table_a :
  assert property (unacked_q <= count_q);
  count_consistent_a :
  assert property (count_q == count_t'(push_seq_q - free_q));
  held_consistent_a :
  assert property (held_q == count_t'(push_seq_q - ack_q) && held_q <= count_q);
  unacked_consistent_a :
  assert property (unacked_q == count_t'(next_new_q - ack_q));
  sent_before_pushed_a :
  assert property (count_t'(next_new_q - free_q) <= count_q);
  free_acknowledged_a :
  assert property (free_go |-> free_q != ack_q && count_t'(ack_q - free_q) <= count_q);
  free_not_in_window_a :
  assert property (free_go |-> count_t'(free_q - ack_q) > unacked_q);

  // Credit and sending
  new_within_credit_a :
  assert property (take_new |-> look_charge_q <= credit_t'(limit_q - charged_q));
  new_after_afc_a :
  assert property (take_new |-> afc_seen_q && link_up && !replay_active_q);
  new_frame_exists_a :
  assert property (take_new |-> next_new_q != push_seq_q);
  replay_sent_before_a :
  assert property (take_replay |-> count_t'(next_new_q - look_ptr_q) <= count_q
                   && look_ptr_q != next_new_q);
  pointer_pairs_a :
  assert property (ack_less_q == seq_t'(ack_q - 1'b1) && next_new_less_q == seq_t'(next_new_q - 1'b1)
                   && push_seq_less_q == seq_t'(push_seq_q - 1'b1));
  frame_contiguous_a :
  assert property (in_frame_q |-> !(take_init || take_nac || take_afc || take_frame));
  frame_length_a :
  assert property (take_frame |-> look_words_q != '0 && 32'(look_words_q) <= MaxFrameWords);
  busy_bound_a :
  assert property (frames_open_q != 2'd3);
  replay_not_at_next_a :
  assert property (replay_active_q |-> replay_ptr_q != next_new_q);
`endif

endmodule
