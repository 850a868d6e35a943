// Data Out buffer that collects read bytes and streams them out segment by segment.
module mo_rtt_buf
  import mo_pkg::*;
  import mo_rtt_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumSlots = Cfg.DoutBufBytes / AxiStrbWidth,
    localparam int unsigned SpaceWidth = $clog2(NumSlots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Records from the fetch side
    input  logic                       seg_valid_i,
    output logic                       seg_ready_o,
    input  seg_rec_t                   seg_i,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  req_rec_t                   req_i,
    input  logic     [Cfg.NumTags-1:0] ended_next_i,  // next state of the answered or aborting flags
    input  logic     [Cfg.NumTags-1:0] failed_next_i,  // next state of the read failure marks
    output logic     [ SpaceWidth-1:0] release_o,

    // Read data
    input logic          dout_data_valid_i,
    input dout_rd_data_t dout_data_i,

    // Segments to the transmit builder
    output logic       dout_seg_valid_o,
    input  logic       dout_seg_ready_i,
    output dout_seg_t  dout_seg_o,
    output logic       dout_beat_valid_o,
    input  logic       dout_beat_ready_i,
    output dout_beat_t dout_beat_o,

    // Events
    output logic     grant_done_valid_o,
    output tag_t     grant_done_tag_o,
    output logic     lost_valid_o,
    output tag_t     lost_tag_o,
    output logic     fail_valid_o,
    output tag_t     fail_tag_o,
    output logic     tag_err_valid_o,
    output tag_err_t tag_err_o,
    output logic     err_valid_o,
    output err_ev_t  err_o
);

  localparam int unsigned TagIdxWidth = (Cfg.NumTags > 1) ? $clog2(Cfg.NumTags) : 1;
  localparam int unsigned SlotBytes = AxiStrbWidth;
  localparam int unsigned SlotBits = AxiDataWidth;
  localparam int unsigned RowBits = 2 * SlotBits;
  localparam int unsigned RowWords = RowBits / LinkDataWidth;
  localparam int unsigned NumRows = NumSlots / 2;
  localparam int unsigned RowAddrWidth = $clog2(NumRows);
  localparam int unsigned SlotPtrWidth = $clog2(NumSlots) + 1;  // with a wrap bit
  localparam int unsigned WordIdxWidth = $clog2(RowWords);
  localparam int unsigned RowWordCountWidth = $clog2(RowWords + 1);
  localparam int unsigned SegBeatWidth = DoutSegWidth - 2;
  localparam int unsigned SegSlotWidth = DoutSegWidth - 3;
  localparam int unsigned SegDepth = 16;
  localparam int unsigned ReqDepth = 32;
  localparam int unsigned RowDepth = 3;
  localparam int unsigned SegCountWidth = $clog2(SegDepth + 1);
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned RowCountWidth = $clog2(RowDepth + 1);

  typedef logic [SlotPtrWidth-1:0] slot_ptr_t;

  // Words of a buffer row that belong to the segment
  typedef struct packed {
    logic [WordIdxWidth-1:0]      first;
    logic [RowWordCountWidth-1:0] words;
    logic                         seg_last;
    logic                         grant_last;
    tag_t                         tag;
  } row_meta_t;

  typedef struct packed {
    logic [RowBits-1:0] data;
    row_meta_t          meta;
  } row_t;

  typedef enum logic [1:0] {
    RdIdle,
    RdStream,
    RdDrop
  } rd_state_e;

  // RECORD QUEUES
  logic                         head_valid;
  logic                         head_pop;
  seg_rec_t                     head;
  logic                         req_head_valid;
  logic                         req_pop;
  req_rec_t                     req_head;
  // verilator lint_off UNUSEDSIGNAL
  logic     [SegCountWidth-1:0] seg_count;  // ready marks full
  logic     [ReqCountWidth-1:0] req_count;  // ready marks full
  // verilator lint_on UNUSEDSIGNAL

  mo_fifo #(
      .data_t(seg_rec_t),
      .Depth (SegDepth)
  ) u_segs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (seg_valid_i),
      .in_ready_o (seg_ready_o),
      .in_data_i  (seg_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (seg_count)
  );

  mo_fifo #(
      .data_t(req_rec_t),
      .Depth (ReqDepth)
  ) u_reqs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_i),
      .out_valid_o(req_head_valid),
      .out_ready_i(req_pop),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  // INPUT REGISTER
  logic          beat_valid_q;
  // The byte count is implied by the request length, so nbytes is only checked.
  // verilator lint_off UNUSEDSIGNAL
  dout_rd_data_t beat_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= dout_data_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dout_data_valid_i) begin
      beat_q <= dout_data_i;
    end
  end

  // WRITER
  // Every beat takes one 16-byte slot, so a row is written when its upper slot
  // arrives or when a segment ends in its lower slot.
  slot_ptr_t                wr_slot_q;
  slot_ptr_t                commit_q;
  logic      [SlotBits-1:0] asm_q;
  logic                     wr_upper;
  logic                     wr_upper_data_q;  // copy of wr_slot_q[0] for the row data
  logic                     seg_end_beat;
  logic                     wr_req;
  logic      [         1:0] commit_step;  // slots made readable by this write
  logic      [ RowBits-1:0] wr_data;
  logic      [SlotBits-1:0] beat_data;
  logic                     seg_err_q;

  assign wr_upper = wr_slot_q[0];
  assign seg_end_beat = beat_valid_q && beat_q.last && req_head.seg_end;
  assign wr_req = beat_valid_q && (wr_upper || seg_end_beat);
  // The requests after a failed one still return source data, so every beat
  // after the error is zeroed up to the segment end.
  assign beat_data = seg_err_q ? '0 : beat_q.data;
  assign wr_data = {beat_data, wr_upper_data_q ? asm_q : beat_data};
  assign req_pop = beat_valid_q && beat_q.last;
  assign commit_step = wr_slot_q[1:0] + 2'd1 - commit_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= '0;
      wr_upper_data_q <= 1'b0;
      commit_q <= '0;
    end else begin
      if (beat_valid_q) begin
        wr_slot_q <= wr_slot_q + 1'b1;
        wr_upper_data_q <= !wr_upper_data_q;
      end
      if (wr_req) begin
        commit_q <= wr_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && !wr_upper_data_q) begin
      asm_q <= beat_data;
    end
  end

  // READ ERRORS
  rd_state_e rd_state_q;
  logic      offer_now;
  logic      first_err;
  logic      header_out;
  logic      pad;

  // An error in a segment whose header is committed pads the packet, since the
  // beats still come as zeros. Any other error only stops the tag.
  assign first_err = beat_valid_q && beat_q.err && !seg_err_q;
  assign header_out = head_valid && !head.empty && (head.seg_id == req_head.seg_id)
                    && ((rd_state_q == RdStream) || offer_now);
  assign pad = first_err && header_out;
  assign fail_valid_o = first_err;
  assign fail_tag_o = req_head.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_err_q <= 1'b0;
      tag_err_valid_o <= 1'b0;
      err_valid_o <= 1'b0;
    end else begin
      if (seg_end_beat) begin
        seg_err_q <= 1'b0;
      end else if (first_err) begin
        seg_err_q <= 1'b1;
      end
      tag_err_valid_o <= pad;
      err_valid_o <= pad;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pad) begin
      tag_err_o.tag <= req_head.tag;
      tag_err_o.code <= ErrDoutPadded;
      err_o.code <= ErrDoutPadded;
      err_o.tag_valid <= 1'b1;
      err_o.tag <= req_head.tag;
      err_o.info <= '0;
    end
  end

  // BUFFER MACRO
  logic                         rd_issue;
  logic      [RowAddrWidth-1:0] rd_row;
  logic      [     RowBits-1:0] ram_rdata;
  slot_ptr_t                    rd_slot_q;

  assign rd_row = rd_slot_q[RowAddrWidth:1];

  // Writes win the port because read data has no backpressure.
  mo_ram_sp #(
      .Width(RowBits),
      .Depth(NumRows)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr_req || rd_issue),
      .we_i   (wr_req),
      .addr_i (wr_req ? wr_slot_q[RowAddrWidth:1] : rd_row),
      .wdata_i(wr_data),
      .rdata_o(ram_rdata)
  );

  // READER
  logic                              gd_out_now;
  logic                              gd_out_held;  // the offered beat closes a grant
  logic                              beat_valid_out_q;
  logic                              beat_gd_q;
  logic                              head_stop;
  logic                              qry_close;
  slot_ptr_t                         avail_q;  // commit_q - rd_slot_q
  slot_ptr_t                         rd_step;
  logic                              discard_q;
  logic      [     SegBeatWidth-1:0] beats_left_q;
  logic      [     SegSlotWidth-1:0] slots_left_q;
  logic                              seg_out_free;
  logic                              dout_seg_valid_q;
  dout_seg_t                         dout_seg_q;
  logic                              rd_upper;
  logic                              beats_in_two;  // beats_left_q <= 2
  logic                              beats_in_four;  // beats_left_q <= 4
  logic                              avail_one;
  logic                              avail_two;
  logic                              rd_ready;  // a row read is due unless a write takes the port
  logic                              two_slots;
  logic      [                  1:0] row_slots;
  logic      [RowWordCountWidth-1:0] row_cap;
  logic      [RowWordCountWidth-1:0] row_words;
  logic                              row_room;
  logic                              row_seg_last;
  slot_ptr_t                         drop_take;
  logic                              drop_short;  // fewer slots readable than left to drop
  logic                              drop_step;
  slot_ptr_t                         drop_avail;
  slot_ptr_t                         drop_rd_slot;
  slot_ptr_t                         drop_end_q;  // rd_slot_q + slots_left_q while dropping
  logic      [     SegSlotWidth-1:0] drop_left;
  logic                              drop_done;
  logic                              gd_rd_now;
  logic                              enter_drop;
  logic      [    RowCountWidth-1:0] row_count;
  logic                              meta_valid_q;
  row_meta_t                         meta_q;

  // HEAD LOOKUP
  // The tag flags of the queue head are looked up in the next state of their
  // vectors and registered, so no decision of the reader waits on a 256-way
  // select. The head lengths are registered in the same cycle. Every new head
  // spends one cycle here before it can be offered or dropped, which the reader
  // hides because it reads rows twice as fast as the stream takes them.
  logic                    head_look_q;  // the looked-up values belong to the head
  logic                    head_stop_q;
  logic                    head_failed_q;
  logic                    head_ended_q;
  logic [SegBeatWidth-1:0] head_beats_q;
  logic [SegSlotWidth-1:0] head_slots_q;
  logic                    head_ended_next;
  logic                    head_failed_next;

  assign head_ended_next  = ended_next_i[head.tag[TagIdxWidth-1:0]];
  assign head_failed_next = failed_next_i[head.tag[TagIdxWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_look_q <= 1'b0;
    end else begin
      head_look_q <= head_valid && !head_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    head_stop_q <= head_ended_next || head_failed_next;
    head_failed_q <= head_failed_next;
    head_ended_q <= head_ended_next;
    head_beats_q <= SegBeatWidth'((head.length + seg_len_t'(7)) >> 3);
    head_slots_q <= SegSlotWidth'((head.length + seg_len_t'(SlotBytes - 1)) >> 4);
  end

  assign head_stop = head_stop_q;
  // A new offer waits for the offer register to empty rather than for its
  // handshake, which keeps the transmit builder's pick and the task management
  // hold behind it off the reader. The reader is still streaming the previous
  // segment when it is taken, so no cycle is lost while data flows.
  assign seg_out_free = !dout_seg_valid_q;

  // Idle decisions on the head record
  logic early_data;

  // A segment is offered when its first beat arrives from the DMA, a cycle before
  // that beat is written. The rest comes at full rate, and a stall inside the packet
  // is legal on the stream. A first beat with an error keeps the header back.
  assign early_data = dout_data_valid_i && !dout_data_i.err && !seg_err_q
                    && !(beat_valid_q && beat_q.err);
  assign offer_now = (rd_state_q == RdIdle) && head_valid && head_look_q && !head.empty && !head_stop
                   && !discard_q && ((avail_q != '0) || early_data) && seg_out_free;
  assign enter_drop = (rd_state_q == RdIdle) && head_valid && head_look_q && !head.empty
                    && (head_stop || discard_q);
  assign lost_valid_o = enter_drop && !discard_q && !head.query && head_ended_q;
  assign lost_tag_o = head.tag;

  // Row reads while streaming
  // The row end is found by comparing the beats left with both row sizes at
  // once, so no compare waits on the picked size.
  assign rd_upper = rd_slot_q[0];
  assign beats_in_two = beats_left_q <= SegBeatWidth'(2);
  assign beats_in_four = beats_left_q <= SegBeatWidth'(RowWords);
  assign two_slots = !rd_upper && !beats_in_two;
  assign row_slots = two_slots ? 2'd2 : 2'd1;
  assign row_cap = rd_upper ? RowWordCountWidth'(2) : RowWordCountWidth'(RowWords);
  assign row_seg_last = rd_upper ? beats_in_two : beats_in_four;
  assign row_words = row_seg_last ? RowWordCountWidth'(beats_left_q) : row_cap;
  assign row_room = (row_count + RowCountWidth'(meta_valid_q)) < RowCountWidth'(RowDepth);
  assign avail_one = avail_q != '0;
  assign avail_two = avail_q >= slot_ptr_t'(2);
  assign rd_ready = (rd_state_q == RdStream) && row_room && (two_slots ? avail_two : avail_one);
  assign rd_issue = rd_ready && !wr_req;

  // Dropped data is let go as soon as it is committed.
  assign drop_short = SegSlotWidth'(avail_q) < slots_left_q;
  assign drop_take = drop_short ? avail_q : slot_ptr_t'(slots_left_q);
  assign drop_done = (rd_state_q == RdDrop) && (slots_left_q == '0);
  assign drop_step = (rd_state_q == RdDrop) && !drop_done;

  // Drop updates for both outcomes of the compare
  assign drop_avail = drop_short ? (wr_req ? slot_ptr_t'(commit_step) : '0)
                                 : avail_q + (wr_req ? slot_ptr_t'(commit_step) : '0)
                                   - slot_ptr_t'(slots_left_q);
  assign drop_rd_slot = drop_short ? commit_q : drop_end_q;
  assign drop_left = drop_short ? slots_left_q - SegSlotWidth'(avail_q) : '0;

  // A grant closes here when it was discarded, and the output side has the port first.
  // The reader waits while the last beat of a grant is offered, whether or not
  // it is taken, so the transmit ready never reaches the record queue.
  // A Query write holds no grant of the receive parser, so it closes with a
  // discard record to the transmit builder instead.
  assign gd_out_held = beat_valid_out_q && beat_gd_q;
  assign gd_rd_now = !gd_out_held && !head.query
                   && (((rd_state_q == RdIdle) && head_valid && head.empty)
                       || (drop_done && head.grant_last));
  assign qry_close = head_valid && head.query && seg_out_free
                   && (((rd_state_q == RdIdle) && head.empty) || drop_done);

  always_comb begin
    head_pop = 1'b0;
    if (rd_state_q == RdIdle && head_valid && head.empty) begin
      head_pop = head.query ? qry_close : gd_rd_now;
    end else if (drop_done) begin
      head_pop = head.query ? qry_close : (gd_rd_now || !head.grant_last);
    end else if (rd_issue && row_seg_last) begin
      head_pop = 1'b1;
    end
  end

  // The end of a drop is summed while the reader is idle, so the drop step only
  // selects between it and the commit pointer. The sum of rd_slot_q and
  // slots_left_q holds still while the drop goes on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_end_q <= '0;
    end else if (rd_state_q == RdIdle) begin
      drop_end_q <= rd_slot_q + slot_ptr_t'(head_slots_q);
    end
  end

  // The readable count is kept as a register, so the drop amount is one compare
  // away from it rather than a subtract and a compare. A row read never meets
  // a row write, so the read step is formed without the write request and the
  // write request only picks a sum.
  always_comb begin
    rd_step = '0;
    if (rd_ready) begin
      rd_step = slot_ptr_t'(row_slots);
    end
  end

  // The write request picks its sum with gates rather than a multiplexer,
  // which synthesis would otherwise fold into one adder behind the request.
  slot_ptr_t avail_written;
  slot_ptr_t avail_read;
  slot_ptr_t avail_next;

  assign avail_written = avail_q + slot_ptr_t'(commit_step);
  assign avail_read = avail_q - rd_step;
  assign avail_next = ({SlotPtrWidth{wr_req}} & avail_written)
                    | ({SlotPtrWidth{!wr_req}} & avail_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else if (drop_step) begin
      avail_q <= drop_avail;
    end else begin
      avail_q <= avail_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_slot_q <= '0;
      discard_q <= 1'b0;
      beats_left_q <= '0;
      slots_left_q <= '0;
      dout_seg_valid_q <= 1'b0;
      release_o <= '0;
    end else begin
      release_o <= '0;
      if (dout_seg_ready_i) begin
        dout_seg_valid_q <= 1'b0;
      end
      case (rd_state_q)
        RdIdle: begin
          if (offer_now) begin
            rd_state_q <= RdStream;
            beats_left_q <= head_beats_q;
            dout_seg_valid_q <= 1'b1;
          end else if (enter_drop) begin
            rd_state_q   <= RdDrop;
            slots_left_q <= head_slots_q;
          end else if (head_pop) begin
            discard_q <= 1'b0;
          end
        end
        RdStream: begin
          if (rd_issue) begin
            rd_slot_q <= rd_slot_q + slot_ptr_t'(row_slots);
            beats_left_q <= beats_left_q - SegBeatWidth'(row_words);
            release_o <= SpaceWidth'(row_slots);
            if (row_seg_last) begin
              rd_state_q <= RdIdle;
            end
          end
        end
        RdDrop: begin
          if (drop_done) begin
            if (head_pop) begin
              rd_state_q <= RdIdle;
              discard_q  <= !head.grant_last;
            end
          end else begin
            rd_slot_q <= drop_rd_slot;
            slots_left_q <= drop_left;
            release_o <= SpaceWidth'(drop_take);
          end
        end
        default: ;
      endcase
      if (qry_close) begin
        dout_seg_valid_q <= 1'b1;
      end
    end
  end

  // The read error lookup only counts for a segment that was read. A Query write
  // discarded at its boundary was stopped by its tag ending.
  always_ff @(posedge clk_i) begin
    if (offer_now || qry_close) begin
      dout_seg_q.tag <= head.tag;
      dout_seg_q.lun <= head.lun;
      dout_seg_q.offset <= head.offset;
      dout_seg_q.length <= len_t'(head.length);
      dout_seg_q.query <= head.query;
      dout_seg_q.discard <= qry_close;
      dout_seg_q.read_failed <= qry_close && !head.empty && head_failed_q;
    end
  end

  assign dout_seg_valid_o = dout_seg_valid_q;
  assign dout_seg_o = dout_seg_q;

  // ROW QUEUE
  logic row_valid;
  logic row_pop;
  row_t row_head;
  row_t row_in;
  // verilator lint_off UNUSEDSIGNAL
  logic row_in_ready;  // checked by row_room
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
    end else begin
      meta_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      meta_q.first <= rd_upper ? WordIdxWidth'(2) : '0;
      meta_q.words <= row_words;
      meta_q.seg_last <= row_seg_last;
      meta_q.grant_last <= row_seg_last && head.grant_last && !head.query;
      meta_q.tag <= head.tag;
    end
  end

  assign row_in.data = ram_rdata;
  assign row_in.meta = meta_q;

  mo_fifo #(
      .data_t(row_t),
      .Depth (RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (meta_valid_q),
      .in_ready_o (row_in_ready),
      .in_data_i  (row_in),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head),
      .count_o    (row_count)
  );

  // BEAT OUTPUT
  logic       [WordIdxWidth-1:0] word_cnt_q;
  logic       [WordIdxWidth-1:0] word_sel;
  logic                          row_last_word;
  logic                          beat_load;
  dout_beat_t                    beat_out_q;
  tag_t                          beat_tag_q;

  assign word_sel = row_head.meta.first + word_cnt_q;
  assign row_last_word = (RowWordCountWidth'(word_cnt_q) + 1'b1) == row_head.meta.words;
  assign beat_load = row_valid && (!beat_valid_out_q || dout_beat_ready_i);
  assign row_pop = beat_load && row_last_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_cnt_q <= '0;
      beat_valid_out_q <= 1'b0;
      beat_gd_q <= 1'b0;
    end else if (beat_load) begin
      word_cnt_q <= row_last_word ? '0 : word_cnt_q + 1'b1;
      beat_valid_out_q <= 1'b1;
      beat_gd_q <= row_last_word && row_head.meta.grant_last;
    end else if (dout_beat_ready_i) begin
      beat_valid_out_q <= 1'b0;
      beat_gd_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_out_q.data <= row_head.data[LinkDataWidth*word_sel+:LinkDataWidth];
      beat_out_q.last <= row_last_word && row_head.meta.seg_last;
      beat_tag_q <= row_head.meta.tag;
    end
  end

  assign dout_beat_valid_o = beat_valid_out_q;
  assign dout_beat_o = beat_out_q;

  // GRANT DONE EVENTS
  assign gd_out_now = beat_valid_out_q && dout_beat_ready_i && beat_gd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_done_valid_o <= 1'b0;
    end else begin
      grant_done_valid_o <= gd_out_now || gd_rd_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gd_out_now) begin
      grant_done_tag_o <= beat_tag_q;
    end else if (gd_rd_now) begin
      grant_done_tag_o <= head.tag;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); data_has_request_a :
  assert property (beat_valid_q |-> req_head_valid);
  data_beat_size_a :
  assert property (dout_data_valid_i |-> dout_data_i.nbytes != '0 && dout_data_i.nbytes <= 5'd16);
  full_beat_inside_a :
  assert property (dout_data_valid_i && !dout_data_i.last |-> dout_data_i.nbytes == 5'd16);
  upper_copy_a :
  assert property (wr_upper_data_q == wr_slot_q[0]);
  commit_behind_writer_a :
  assert property (wr_slot_q - commit_q <= slot_ptr_t'(2));
  reader_behind_commit_a :
  assert property (avail_q <= slot_ptr_t'(NumSlots));
  avail_tracks_a :
  assert property (avail_q == commit_q - rd_slot_q);
  drop_end_a :
  assert property (rd_state_q == RdDrop |-> drop_end_q == rd_slot_q + slot_ptr_t'(slots_left_q));
  row_no_overflow_a :
  assert property (meta_valid_q |-> row_in_ready);
  no_port_clash_a :
  assert property (!(wr_req && rd_issue));
  one_done_a :
  assert property (!(gd_out_now && gd_rd_now));
  seg_offer_nonzero_a :
  assert property (offer_now |-> head.length != '0);
  one_offer_a :
  assert property (!(offer_now && qry_close));
  query_single_segment_a :
  assert property (head_valid && head.query |-> head.grant_last);
  head_look_valid_a :
  assert property (head_look_q |-> head_valid);
  head_lengths_a :
  assert property (head_look_q |-> head_beats_q == SegBeatWidth'((head.length + seg_len_t'(7)) >> 3)
                   && head_slots_q == SegSlotWidth'((head.length + seg_len_t'(15)) >> 4));
  head_flags_a :
  assert property (head_look_q |-> head_ended_q == $past(head_ended_next)
                   && head_failed_q == $past(head_failed_next)
                   && head_stop_q == (head_ended_q || head_failed_q));
  stream_has_head_a :
  assert property (rd_state_q != RdIdle |-> head_valid && !head.empty);
  dout_seg_stable_a :
  assert property (dout_seg_valid_o && !dout_seg_ready_i |=> dout_seg_valid_o && $stable(
      dout_seg_o
  ));
  dout_beat_stable_a :
  assert property (dout_beat_valid_o && !dout_beat_ready_i |=> dout_beat_valid_o && $stable(
      dout_beat_o
  ));
`endif

endmodule
