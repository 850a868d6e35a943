// Link delivery: reads committed frames from the receive buffer as upper packets and returns credit.
module mo_link_deliver
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords),
    localparam int unsigned TailWidth = $clog2(Cfg.RxFrames + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic session_i,
    input logic flush_i,
    input logic run_i,  // upper side out of reset

    // Committed frames
    input logic                   commit_valid_i,
    input bytes_t                 commit_bytes_i,
    input logic                   commit_first_i,
    input logic                   commit_last_i,
    input logic   [TailWidth-1:0] tail_frames_i,

    // Receive buffer reads
    output logic                    buf_rd_o,
    output logic [BufAddrWidth-1:0] buf_rd_addr_o,
    input  logic [   WordWidth-1:0] buf_rd_data_i,

    // Credit
    output logic    free_valid_o,
    output credit_t free_charge_o,
    output credit_t credit_limit_o,
    output logic    credit_rise_o,

    // Upper receive stream
    output logic [WordWidth-1:0] up_data_o,
    output logic [KeepWidth-1:0] up_keep_o,
    output logic                 up_last_o,
    output logic                 up_valid_o,
    input  logic                 up_ready_i,

    output link_events_t events_o
);

  localparam int unsigned Slots = Cfg.RxFrames;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam logic [BufAddrWidth-1:0] LastAddr = BufAddrWidth'(Cfg.BufWords - 1);
  localparam logic [BufAddrWidth:0] BufSpan = (BufAddrWidth + 1)'(Cfg.BufWords);
  localparam credit_t BufCharge = credit_t'(Cfg.BufWords);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(Slots - 1);

  typedef logic [BufAddrWidth-1:0] buf_addr_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [OutCountWidth-1:0] out_count_t;

  localparam out_count_t OutFull = out_count_t'(OutDepth);

  typedef struct packed {
    logic [WordWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic                 last;
    logic                 frame_end;  // final word of its frame
    slot_t                slot;
    logic                 open;       // its packet has no last frame committed yet
    logic                 start;      // first word of a first frame
    logic                 drop;       // leaves without being offered
  } beat_t;

  function automatic slot_t slot_after(input slot_t slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [KeepWidth-1:0] tail_keep(input logic [2:0] tail_bytes);
    logic [KeepWidth-1:0] keep;
    keep = '1;
    if (tail_bytes != '0) begin
      keep = KeepWidth'((16'd1 << tail_bytes) - 16'd1);
    end
    return keep;
  endfunction

  logic close_all;  // a packet's last frame is committed
  logic drop_open;  // the flush drops frames of a packet left open
  logic cut;
  logic stop;  // the upper side was reset inside a packet
  logic reader_stop;  // ... and the reader has not passed its end
  logic first_cut;  // a first frame arrives inside a packet
  logic hold;  // the reader takes no step this cycle
  logic ended;  // open slots already read leave the packet

  assign close_all = commit_valid_i && commit_last_i;
  assign drop_open = flush_i && (tail_frames_i != '0);
  assign hold = flush_i || stop;
  assign ended = reader_stop || first_cut;

  // FRAME RING
  // Every committed frame holds a slot until its charge is freed. The reader
  // walks the slots ahead of the free pointer.
  buf_addr_t                slot_addr_q                                                   [Slots];
  frame_words_t             slot_words_q                                                  [Slots];
  logic         [      2:0] slot_tail_bytes_q                                             [Slots];
  logic         [Slots-1:0] slot_first_q;
  logic         [Slots-1:0] slot_last_q;
  logic         [Slots-1:0] slot_open_q;
  logic         [Slots-1:0] slot_dropped_q;
  logic         [Slots-1:0] slot_done_q;
  logic         [Slots-1:0] slot_started_q;  // reached by the reader since its commit

  slot_t                    wr_slot_q;
  slot_t                    rd_slot_q;
  slot_t                    hd_slot_q;
  count_t                   unread_q;  // committed, not yet reached by the reader
  count_t                   started_q;  // reached by the reader, not yet freed
  frame_words_t             commit_words;

  logic                     reader_take;  // reader starts or skips the frame at rd_slot_q
  logic                     free_pop;
  logic                     done_set;
  slot_t                    done_slot;
  logic                     skip_mark;
  logic                     quiet_mark;
  logic                     abandon;  // the reader leaves its frame unfinished
  slot_t                    abandon_slot;

  assign commit_words = frame_words_t'(commit_bytes_i[BytesWidth-1:3])
                        + frame_words_t'(commit_bytes_i[2:0] != '0);

  // Start address of each committed frame. Commits are at least three cycles
  // apart, so the wrap has a cycle of its own.
  buf_addr_t                  commit_addr_q;
  logic                       sum_valid_q;
  logic      [BufAddrWidth:0] sum_q;
  logic      [BufAddrWidth:0] sum_wrapped;

  assign sum_wrapped = sum_q - BufSpan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_addr_q <= '0;
      sum_valid_q   <= 1'b0;
      sum_q         <= '0;
    end else begin
      sum_valid_q <= commit_valid_i;
      if (commit_valid_i) begin
        sum_q <= {1'b0, commit_addr_q} + (BufAddrWidth + 1)'(commit_bytes_i[BytesWidth-1:3])
                 + (BufAddrWidth + 1)'(commit_bytes_i[2:0] != '0);
      end
      if (sum_valid_q) begin
        commit_addr_q <= sum_wrapped[BufAddrWidth] ? sum_q[BufAddrWidth-1:0]
                                                   : sum_wrapped[BufAddrWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      slot_addr_q[wr_slot_q]       <= commit_addr_q;
      slot_words_q[wr_slot_q]      <= commit_words;
      slot_tail_bytes_q[wr_slot_q] <= commit_bytes_i[2:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_first_q   <= '0;
      slot_last_q    <= '0;
      slot_open_q    <= '0;
      slot_dropped_q <= '0;
      slot_done_q    <= '0;
      slot_started_q <= '0;
    end else begin
      if (close_all) begin
        slot_open_q <= '0;
      end

      // A packet ended inside delivery keeps the slots it has read out of
      // the flush, because their beats may still be on their way out.
      if (ended) begin
        slot_open_q <= slot_open_q & ~slot_started_q;
      end
      if (drop_open) begin
        slot_dropped_q <= slot_dropped_q | slot_open_q;
        slot_open_q    <= '0;
      end
      if (skip_mark) begin
        slot_dropped_q[rd_slot_q] <= 1'b1;
      end
      if (done_set) begin
        slot_done_q[done_slot] <= 1'b1;
      end
      if (abandon) begin
        slot_done_q[abandon_slot] <= 1'b1;
      end
      if (quiet_mark) begin
        slot_done_q[rd_slot_q] <= 1'b1;
      end
      if (reader_take) begin
        slot_started_q[rd_slot_q] <= 1'b1;
      end
      if (free_pop) begin
        slot_open_q[hd_slot_q] <= 1'b0;
      end
      if (commit_valid_i) begin
        slot_first_q[wr_slot_q]   <= commit_first_i;
        slot_last_q[wr_slot_q]    <= commit_last_i;
        slot_open_q[wr_slot_q]    <= !commit_last_i;
        slot_dropped_q[wr_slot_q] <= 1'b0;
        slot_done_q[wr_slot_q]    <= 1'b0;
        slot_started_q[wr_slot_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      hd_slot_q <= '0;
      unread_q  <= '0;
      started_q <= '0;
    end else begin
      if (commit_valid_i) begin
        wr_slot_q <= slot_after(wr_slot_q);
      end
      if (reader_take) begin
        rd_slot_q <= slot_after(rd_slot_q);
      end
      if (free_pop) begin
        hd_slot_q <= slot_after(hd_slot_q);
      end
      if (commit_valid_i && !reader_take) begin
        unread_q <= unread_q + 1'b1;
      end else if (reader_take && !commit_valid_i) begin
        unread_q <= unread_q - 1'b1;
      end
      if (reader_take && !free_pop) begin
        started_q <= started_q + 1'b1;
      end else if (free_pop && !reader_take) begin
        started_q <= started_q - 1'b1;
      end
    end
  end

  // READER
  out_count_t         out_count_q;
  logic               zero_pending_q;
  logic               inflight_q;
  logic               room;
  logic               cur_busy;
  logic               have_next;
  logic               next_skip;
  logic               next_start;
  logic               issue_cur;
  logic               issue;
  frame_words_t       cur_left_q;  // words of the current frame still to read
  buf_addr_t          cur_addr_q;
  slot_t              cur_slot_q;
  logic               cur_last_q;
  logic         [2:0] cur_tail_bytes_q;
  logic               cur_open_q;
  logic               in_packet_q;  // last frame started was not a packet's last
  logic               skip_rest_q;  // frames left of a packet ended upstream
  buf_addr_t          issue_addr;
  buf_addr_t          issue_addr_next;
  frame_words_t       issue_left;
  logic               issue_end;
  logic               issue_frame_last;
  beat_t              issue_beat;
  beat_t              inflight_beat_q;

  // The output buffer holds three beats, so reads run at full rate without
  // looking at the upper ready.
  assign room = !hold && !zero_pending_q && (out_count_q + out_count_t'(inflight_q) < OutFull);
  assign cur_busy = (cur_left_q != '0);
  assign have_next = (unread_q != '0);

  // A frame that would open a packet without the first flag is skipped.
  assign next_skip = !hold && !cur_busy && have_next
                     && (slot_dropped_q[rd_slot_q] || (!in_packet_q && !slot_first_q[rd_slot_q]));

  // A first frame inside a packet means the packet lost its last frame at the
  // peer. The packet is ended by a cut beat before the frame starts its own.
  assign first_cut = !hold && !cur_busy && have_next && in_packet_q && !zero_pending_q
                     && slot_first_q[rd_slot_q] && !slot_dropped_q[rd_slot_q];

  assign next_start = !cur_busy && have_next && !next_skip && !first_cut && room;
  assign issue_cur = cur_busy && room;
  assign issue = issue_cur || next_start;
  assign reader_take = next_skip || next_start;
  assign skip_mark = next_skip && !slot_dropped_q[rd_slot_q] && !skip_rest_q;
  assign quiet_mark = next_skip && !slot_dropped_q[rd_slot_q] && skip_rest_q;
  assign abandon = reader_stop && cur_busy;
  assign abandon_slot = cur_slot_q;

  assign issue_addr = cur_busy ? cur_addr_q : slot_addr_q[rd_slot_q];
  assign issue_addr_next = (issue_addr == LastAddr) ? '0 : issue_addr + 1'b1;
  assign issue_left = cur_busy ? cur_left_q - 1'b1 : slot_words_q[rd_slot_q] - 1'b1;
  assign issue_end = (issue_left == '0);
  assign issue_frame_last = cur_busy ? cur_last_q : slot_last_q[rd_slot_q];

  always_comb begin
    issue_beat = '0;
    issue_beat.last = issue_end && issue_frame_last;
    issue_beat.keep = issue_beat.last ?
        tail_keep(cur_busy ? cur_tail_bytes_q : slot_tail_bytes_q[rd_slot_q]) : '1;
    issue_beat.frame_end = issue_end;
    issue_beat.slot = cur_busy ? cur_slot_q : rd_slot_q;
    issue_beat.open = (cur_busy ? cur_open_q : slot_open_q[rd_slot_q]) && !close_all;
    issue_beat.start = !cur_busy && slot_first_q[rd_slot_q];
  end

  assign buf_rd_o = issue;
  assign buf_rd_addr_o = issue_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_left_q       <= '0;
      cur_addr_q       <= '0;
      cur_slot_q       <= '0;
      cur_last_q       <= 1'b0;
      cur_tail_bytes_q <= '0;
      cur_open_q       <= 1'b0;
      in_packet_q      <= 1'b0;
      skip_rest_q      <= 1'b0;
      inflight_q       <= 1'b0;
      inflight_beat_q  <= '0;
    end else begin
      inflight_q <= issue;
      if (issue) begin
        inflight_beat_q <= issue_beat;
      end else if (close_all || ended) begin
        inflight_beat_q.open <= 1'b0;
      end

      if (next_start) begin
        cur_slot_q       <= rd_slot_q;
        cur_last_q       <= slot_last_q[rd_slot_q];
        cur_tail_bytes_q <= slot_tail_bytes_q[rd_slot_q];
        cur_open_q       <= slot_open_q[rd_slot_q] && !close_all;
        in_packet_q      <= !slot_last_q[rd_slot_q];
      end else if (close_all) begin
        cur_open_q <= 1'b0;
      end
      if (issue) begin
        cur_left_q <= issue_left;
        cur_addr_q <= issue_addr_next;
      end

      // The flush abandons a frame of the packet left open.
      if (cut) begin
        cur_left_q  <= '0;
        cur_open_q  <= 1'b0;
        in_packet_q <= 1'b0;
      end

      // A packet ended upstream is read no further, and the frames it has
      // left are skipped up to its last frame or the next first frame.
      if (reader_stop) begin
        cur_left_q  <= '0;
        cur_open_q  <= 1'b0;
        in_packet_q <= 1'b0;
        skip_rest_q <= in_packet_q;
      end else if (next_start || (next_skip && slot_last_q[rd_slot_q])) begin
        skip_rest_q <= 1'b0;
      end

      if (first_cut) begin
        cur_open_q  <= 1'b0;
        in_packet_q <= 1'b0;
      end
    end
  end

  // OUTPUT BUFFER
  beat_t out_q[OutDepth];
  beat_t out_d[OutDepth];
  out_count_t out_count_d;
  out_count_t kept_count;
  logic up_open_q;  // a packet is in progress upstream
  logic pop;
  logic push_data;
  logic push_zero;
  logic zero_needed;
  logic up_pop;
  logic sink;  // a withdrawn beat leaves the head
  logic [OutDepth-1:0] mark;  // beats of the packet ended upstream
  logic mark_inflight;
  logic tail_open;  // the ended packet has no last beat on its way out

  assign up_valid_o = (out_count_q != '0) && !out_q[0].drop && run_i;
  assign up_pop = up_valid_o && up_ready_i;
  assign sink = (out_count_q != '0) && out_q[0].drop;
  assign pop = up_pop || sink;
  assign push_data = inflight_q && !(cut && inflight_beat_q.open);
  assign push_zero = zero_pending_q && !inflight_q && (out_count_q != OutFull) && !reader_stop;

  // UPPER SIDE IN RESET
  // The beats of the open packet, up to its last beat, are marked and leave
  // one per cycle unseen. If its last beat is not among them, the reader
  // drops the rest of the packet too.
  assign stop = !run_i && up_open_q;

  always_comb begin
    logic marking;
    marking = stop;
    for (int unsigned i = 0; i < OutDepth; i++) begin
      mark[i] = marking && (out_count_q > out_count_t'(i));
      if (mark[i] && out_q[i].last) begin
        marking = 1'b0;
      end
    end
    mark_inflight = marking;
  end

  assign tail_open = mark_inflight && !(inflight_q && inflight_beat_q.last);
  assign reader_stop = tail_open;

  // A packet is cut only where the reader is inside it. The beat on offer is
  // kept, and later beats of the packet are removed.
  assign cut = drop_open && cur_open_q;

  always_comb begin
    kept_count = out_count_q;
    if (cut && out_count_q != '0) begin
      if (out_count_q == OutFull && !out_q[1].open && !out_q[2].open) begin
        kept_count = OutFull;
      end else if (out_count_q >= out_count_t'(2) && !out_q[1].open) begin
        kept_count = out_count_t'(2);
      end else begin
        kept_count = out_count_t'(1);
      end
    end
  end

  assign zero_needed = cut && !stop && ((out_count_q != '0) ? out_q[0].open : up_open_q);

  always_comb begin
    out_d = out_q;
    out_count_d = kept_count;

    for (int unsigned i = 0; i < OutDepth; i++) begin
      if (mark[i]) begin
        out_d[i].drop = 1'b1;
        out_d[i].open = 1'b0;
      end
    end

    // The kept beat of a cut packet frees nothing, because its frame is dropped.
    // It leaves the open packet, so a later flush adds no second cut beat.
    if (cut && out_q[0].open) begin
      out_d[0].frame_end = 1'b0;
      out_d[0].open      = 1'b0;
    end

    if (pop) begin
      for (int unsigned i = 0; i + 1 < OutDepth; i++) begin
        out_d[i] = out_q[i+1];
      end
      out_count_d = out_count_d - 1'b1;
    end

    if (push_data) begin
      out_d[out_count_d] = inflight_beat_q;
      out_d[out_count_d].data = buf_rd_data_i;
      out_d[out_count_d].drop = mark_inflight;
      out_count_d = out_count_d + 1'b1;
    end else if (push_zero) begin
      out_d[out_count_d] = '0;
      out_d[out_count_d].last = 1'b1;
      out_count_d = out_count_d + 1'b1;
    end

    if (close_all || ended) begin
      for (int unsigned i = 0; i < OutDepth; i++) begin
        out_d[i].open = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q    <= '0;
      up_open_q      <= 1'b0;
      zero_pending_q <= 1'b0;
      for (int unsigned i = 0; i < OutDepth; i++) begin
        out_q[i] <= '0;
      end
    end else begin
      out_count_q <= out_count_d;
      out_q       <= out_d;
      if (up_pop) begin
        up_open_q <= !out_q[0].last;
      end else if (stop) begin
        up_open_q <= 1'b0;
      end
      if (zero_needed || first_cut) begin
        zero_pending_q <= 1'b1;
      end else if (push_zero || reader_stop) begin
        zero_pending_q <= 1'b0;
      end
    end
  end

  assign up_data_o = out_q[0].data;
  assign up_keep_o = out_q[0].keep;
  assign up_last_o = out_q[0].last;

  assign done_set  = pop && out_q[0].frame_end;
  assign done_slot = out_q[0].slot;

  // FREEING
  logic    free_valid_q;
  credit_t free_charge_q;
  logic    discard_q;
  logic    head_done;
  logic    head_dropped;

  assign head_done = slot_done_q[hd_slot_q];
  assign head_dropped = slot_dropped_q[hd_slot_q];
  assign free_pop = (started_q != '0) && (head_done || head_dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q  <= 1'b0;
      free_charge_q <= '0;
      discard_q     <= 1'b0;
    end else begin
      free_valid_q <= free_pop;
      free_charge_q <= (slot_words_q[hd_slot_q] < frame_words_t'(MinCharge))
                       ? credit_t'(MinCharge) : credit_t'(slot_words_q[hd_slot_q]);
      discard_q <= free_pop && head_dropped && !head_done;
    end
  end

  assign free_valid_o  = free_valid_q;
  assign free_charge_o = free_charge_q;

  // CREDIT LIMIT
  // The limit is the charge freed so far plus the buffer size, less the charge
  // committed before the session started. Each step is one add.
  credit_t commit_charge_q;
  logic    commit_charge_valid_q;
  credit_t committed_q;
  credit_t freed_q;
  credit_t offset_q;
  credit_t limit_q;
  logic    session_seen_q;  // a session has started since reset
  logic    rise_pipe_q;
  logic    rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_charge_q       <= '0;
      commit_charge_valid_q <= 1'b0;
      committed_q           <= '0;
      freed_q               <= '0;
      offset_q              <= BufCharge;
      limit_q               <= '0;
      session_seen_q        <= 1'b0;
      rise_pipe_q           <= 1'b0;
      rise_q                <= 1'b0;
    end else begin
      commit_charge_valid_q <= commit_valid_i;
      commit_charge_q       <= frame_charge(commit_bytes_i);
      if (commit_charge_valid_q) begin
        committed_q <= committed_q + commit_charge_q;
      end
      if (free_valid_q) begin
        freed_q <= freed_q + free_charge_q;
      end
      if (session_i) begin
        offset_q <= BufCharge - committed_q;
        session_seen_q <= 1'b1;
      end
      // CREDIT reads 0 until the first session sets the limit.
      if (session_seen_q) begin
        limit_q <= freed_q + offset_q;
      end
      rise_pipe_q <= free_valid_q;
      rise_q      <= rise_pipe_q;
    end
  end

  assign credit_limit_o = limit_q;
  assign credit_rise_o  = rise_q;

  // EVENTS
  logic packet_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_end_q <= 1'b0;
    end else begin
      packet_end_q <= stop || first_cut;
    end
  end

  always_comb begin
    events_o                   = '0;
    events_o.rx_discard_tail   = discard_q;
    events_o.rx_discard_packet = packet_end_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Words held for delivery, to check that writes never reach unread words
  int unsigned held_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_words_q <= 0;
    end else begin
      held_words_q <= held_words_q + (commit_valid_i ? int'(commit_words) : 0)
                      - (free_pop ? int'(slot_words_q[hd_slot_q]) : 0);
    end
  end

  ring_no_overflow_a :
  assert property (commit_valid_i |-> int'(unread_q) + int'(started_q) < Slots);

  held_within_buffer_a :
  assert property (held_words_q <= Cfg.BufWords);

  out_no_overflow_a :
  assert property (push_data || push_zero |-> int'(kept_count) - int'(pop) < OutDepth);

  commit_spacing_a :
  assert property (commit_valid_i |=> !commit_valid_i ##1 !commit_valid_i);

  no_commit_at_flush_a :
  assert property (flush_i |-> !commit_valid_i);

  open_only_with_tail_a :
  assert property (flush_i && tail_frames_i == '0 |-> !cur_open_q);

  free_only_started_a :
  assert property (free_pop |-> started_q != '0);

  // A beat on offer is held until taken, unless the upper side is in reset.
  up_stable_a :
  assert property (up_valid_o && !up_ready_i |=> !run_i || (up_valid_o && $stable(
      up_data_o
  ) && $stable(
      up_keep_o
  ) && $stable(
      up_last_o
  )));

  zero_beat_once_a :
  assert property (push_zero |-> !push_data);

  // Packets upstream
  packet_starts_on_first_a :
  assert property (up_valid_o |-> out_q[0].start == !up_open_q);
  cut_beat_ends_packet_a :
  assert property (up_valid_o && up_keep_o == '0 |-> up_last_o && up_open_q);

  // Upper side in reset
  run_withdraw_a :
  assert property (!run_i |-> !up_valid_o);
  run_ends_packet_a :
  assert property (!run_i |=> !up_open_q);
  run_counted_a :
  assert property (stop |=> events_o.rx_discard_packet);
  run_reader_stops_a :
  assert property (reader_stop |=> !cur_busy && !in_packet_q && !zero_pending_q);
  run_marks_prefix_a :
  assert property (out_count_q >= out_count_t'(2) && out_q[1].drop |-> out_q[0].drop && !out_q[0].last);
  run_drop_not_open_a :
  assert property (out_count_q != '0 && out_q[0].drop |-> !out_q[0].open);
  skip_rest_outside_packet_a :
  assert property (skip_rest_q |-> !in_packet_q);

  // First frame inside a packet
  first_cut_counted_a :
  assert property (first_cut |=> events_o.rx_discard_packet && zero_pending_q && !in_packet_q);
  first_cut_alone_a :
  assert property (first_cut |-> !stop && !flush_i);
`endif

endmodule
