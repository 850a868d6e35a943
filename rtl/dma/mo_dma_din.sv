// Data In write path: byte realigner, write buffer and burst hand-off.
module mo_dma_din
  import mo_pkg::*;
  import mo_dma_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Receive parser
    input  logic       din_hdr_valid_i,
    output logic       din_hdr_ready_o,
    input  din_hdr_t   din_hdr_i,
    input  logic       din_beat_valid_i,
    output logic       din_beat_ready_o,
    // Byte validity comes from the header length, so keep is not read.
    // verilator lint_off UNUSEDSIGNAL
    input  link_beat_t din_beat_i,
    // verilator lint_on UNUSEDSIGNAL

    // Cursor
    output logic        creq_valid_o,
    input  logic        creq_ready_i,
    output cursor_req_t creq_o,
    input  logic        creq_done_i,
    output logic        cut_o,
    output len_t        cut_left_o,
    input  logic        chunk_valid_i,
    output logic        chunk_ready_o,
    input  chunk_t      chunk_i,

    // Chunks passed over after a cut, counted as made by the cursor
    output logic skip_valid_o,
    output tag_t skip_tag_o,

    // Write channels
    output logic     burst_valid_o,
    input  logic     burst_ready_i,
    output data_wr_t burst_o,
    output logic     beat_valid_o,
    input  logic     beat_ready_i,
    output wr_beat_t beat_o
);

  localparam int unsigned BufRows = Cfg.DinBufBytes / AxiStrbWidth;
  localparam int unsigned BufPtrWidth = $clog2(BufRows);
  localparam int unsigned BufCountWidth = $clog2(BufRows + 1);
  localparam int unsigned HoldBytes = 32;
  localparam int unsigned HoldCountWidth = $clog2(HoldBytes + 1);
  localparam int unsigned BeatBytes = LinkDataWidth / 8;
  localparam len_t BeatLen = BeatBytes;
  localparam int unsigned WFifoDepth = 4;
  localparam int unsigned WCountWidth = $clog2(WFifoDepth + 1);

  // Occupancy is not needed, each queue's own ready throttles it.
  // verilator lint_off UNUSEDSIGNAL
  logic        [1:0] creq_count;
  logic        [2:0] len_count;
  logic              w_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic        [3:0] burst_count;

  // HEADER SPLIT
  logic              creq_in_ready;
  logic              len_in_ready;
  logic              hdr_fire;
  cursor_req_t       creq_in;
  logic              len_valid;
  logic              len_pop;
  len_t              len_head;

  assign din_hdr_ready_o = creq_in_ready && len_in_ready;
  assign hdr_fire        = din_hdr_valid_i && din_hdr_ready_o;
  assign creq_in.tag     = din_hdr_i.tag;
  assign creq_in.length  = din_hdr_i.length;
  assign creq_in.resp    = din_hdr_i.kind == DinRespBuf;

  mo_fifo #(
      .data_t(cursor_req_t),
      .Depth (2)
  ) u_creq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hdr_fire),
      .in_ready_o (creq_in_ready),
      .in_data_i  (creq_in),
      .out_valid_o(creq_valid_o),
      .out_ready_i(creq_ready_i),
      .out_data_o (creq_o),
      .count_o    (creq_count)
  );

  mo_fifo #(
      .data_t(len_t),
      .Depth (4)
  ) u_len_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hdr_fire),
      .in_ready_o (len_in_ready),
      .in_data_i  (din_hdr_i.length),
      .out_valid_o(len_valid),
      .out_ready_i(len_pop),
      .out_data_o (len_head),
      .count_o    (len_count)
  );

  // BEAT INTAKE
  // A packet may end before its declared length (a cut). Its bytes up to there
  // are written, and the rest of its chunks are passed over without writes.
  logic                      in_active_q;
  len_t                      in_left_q;
  logic                      in_last_q;  // in_left_q fits in one beat
  logic [               3:0] beat_bytes;
  logic                      beat_fire;
  logic                      cut_beat;
  logic                      cut_fire;
  logic                      packet_end;
  logic                      end_ready;
  logic [HoldCountWidth-1:0] hold_count_q;
  logic                      bound_active_q;
  logic                      notice_q;  // a cut waits for the cursor to stop its request
  logic                      room_q;  // the hold register has room for a whole beat

  // A second cut waits while the first one is still being handed over.
  assign beat_bytes = in_last_q ? 4'(in_left_q[3:0]) : 4'(BeatBytes);
  assign cut_beat = din_beat_i.last && !in_last_q;
  assign din_beat_ready_o = in_active_q && room_q && !(cut_beat && (bound_active_q || notice_q));
  assign beat_fire = din_beat_valid_i && din_beat_ready_o;
  assign cut_fire = beat_fire && cut_beat;
  // The packet end is formed from registers and the beat alone rather than from
  // beat_fire, whose wide fan-out would otherwise sit before the length pop.
  assign end_ready = in_active_q && room_q && (in_last_q || (!bound_active_q && !notice_q));
  assign packet_end = din_beat_valid_i && end_ready && (in_last_q || din_beat_i.last);
  assign len_pop = (!in_active_q || packet_end) && len_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_active_q <= 1'b0;
      in_left_q   <= '0;
      in_last_q   <= 1'b0;
    end else if (len_pop) begin
      in_active_q <= len_head != '0;
      in_left_q   <= len_head;
      in_last_q   <= len_head <= BeatLen;
    end else if (packet_end) begin
      in_active_q <= 1'b0;
      in_left_q   <= '0;
      in_last_q   <= 1'b0;
    end else if (beat_fire) begin
      in_left_q <= in_left_q - BeatLen;
      in_last_q <= in_left_q <= 2 * BeatLen;
    end
  end

  // CUT NOTICE
  // Packets are numbered in header order, which is also the cursor's request
  // order. The cursor runs at most two packets ahead of the intake and three
  // behind, so three bits tell a pending request from a finished one. The notice
  // carries the bytes that never came, and the cursor stops once no more than
  // those are left in the request.
  localparam int unsigned PktIdxWidth = 3;

  logic [PktIdxWidth-1:0] next_pkt_q;
  logic [PktIdxWidth-1:0] in_pkt_q;
  logic [PktIdxWidth-1:0] cursor_pkt_q;
  logic [PktIdxWidth-1:0] pkt_ahead;
  logic [PktIdxWidth-1:0] notice_pkt_q;
  len_t                   missing_q;

  assign pkt_ahead = in_pkt_q - cursor_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pkt_q   <= '0;
      in_pkt_q     <= '0;
      cursor_pkt_q <= '0;
      notice_q     <= 1'b0;
      notice_pkt_q <= '0;
    end else begin
      if (len_pop) begin
        in_pkt_q   <= next_pkt_q;
        next_pkt_q <= next_pkt_q + 1'b1;
      end
      if (creq_done_i) begin
        cursor_pkt_q <= cursor_pkt_q + 1'b1;
      end
      if (cut_fire && (pkt_ahead < PktIdxWidth'(4))
          && !(creq_done_i && (in_pkt_q == cursor_pkt_q))) begin
        notice_q     <= 1'b1;
        notice_pkt_q <= in_pkt_q;
      end else if (creq_done_i && (notice_pkt_q == cursor_pkt_q)) begin
        notice_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_fire) begin
      missing_q <= in_left_q - BeatLen;
    end
  end

  assign cut_o = notice_q && (notice_pkt_q == cursor_pkt_q);
  assign cut_left_o = missing_q;

  // CURRENT CHUNK
  logic                            ck_valid_q;
  // Request boundaries do not matter here, packets end on chunk ends.
  // verilator lint_off UNUSEDSIGNAL
  chunk_t                          ck_q;
  // verilator lint_on UNUSEDSIGNAL
  chunk_len_t                      ck_left_q;
  beat_idx_t                       ck_rows_q;

  // ROW BUILD
  // The lane, byte count and last flag of the next row are registered with the
  // chunk, so the row check starts from flip-flops.
  logic       [   HoldBytes*8-1:0] hold_q;
  logic       [     LaneWidth-1:0] lane_q;
  logic       [       LaneWidth:0] row_bytes_q;
  logic                            last_row_q;
  logic                            hold_enough_q;  // hold count covers the row
  logic       [     LaneWidth-1:0] load_lane;
  logic       [       LaneWidth:0] load_room;
  logic       [       LaneWidth:0] load_bytes;
  chunk_len_t                      next_left;
  logic       [       LaneWidth:0] next_bytes;
  logic                            row_fire;
  logic                            chunk_end;
  logic                            row_write;
  logic       [ BufCountWidth-1:0] rows_free_q;
  logic                            rows_free_any_q;  // rows_free_q is not zero
  logic                            burst_in_ready;
  logic                            burst_room_q;  // copy of burst_in_ready
  logic                            burst_room_next;
  logic                            rows_free_any_next;
  logic                            row_ready_q;  // row handshake, formed a cycle ahead
  // The hold register takes its own copy of the row handshake. Without the keep,
  // synthesis joins the copies and the handshake drives the whole hold register
  // through an unbuffered net.
  (* keep *)
  logic                            row_hold_q;
  logic                            bound_reach_q;  // the row reaches the boundary
  logic       [  AxiDataWidth-1:0] row_data;
  logic       [  AxiStrbWidth-1:0] row_strb;
  logic       [  AxiStrbWidth-1:0] strb_full_q;  // strobe of the whole row
  logic       [  AxiStrbWidth-1:0] load_from;  // bytes from the lane up
  logic       [  AxiStrbWidth-1:0] load_strb;
  logic       [  AxiStrbWidth-1:0] next_strb;
  logic       [  AxiStrbWidth-1:0] bound_strb;
  logic       [HoldCountWidth-1:0] bound_reach;

  // CUT BOUNDARY
  // After a cut, bound_q counts the hold bytes up to the end of the cut packet.
  // The row that uses them up takes only what is left and ends its chunk there,
  // so the burst is cut short before its AW is issued. Later chunks of that
  // packet are passed over until the next packet's first chunk.
  logic       [HoldCountWidth-1:0] bound_q;
  logic       [HoldCountWidth-1:0] beyond_q;  // hold bytes past the boundary
  logic                            pass_q;  // passing over the cut packet's chunks
  logic       [       LaneWidth:0] take;
  logic                            bound_end;
  logic                            chunk_take;
  logic                            chunk_pass;

  // A row can always fire while a boundary is counted, because every byte up to
  // the boundary is already in the hold register.
  assign take = (bound_active_q && ({1'b0, bound_q} < {1'b0, HoldCountWidth'(row_bytes_q)}))
              ? (LaneWidth + 1)'(bound_q) : row_bytes_q;

  // Dropped rows only drain the realigner, so they never wait for buffer space.
  assign row_fire = row_ready_q;
  // The boundary is used up when it is no further than the row, which is the
  // same as bound_q == take. The compare is registered with the boundary, so
  // the chunk ready seen by the cursor starts from flip-flops.
  assign bound_end = row_fire && bound_reach_q;
  assign chunk_end = row_fire && (last_row_q || bound_end);
  assign row_write = row_fire && !ck_q.drop;
  assign chunk_ready_o = !ck_valid_q || chunk_end;
  assign chunk_take = chunk_valid_i && chunk_ready_o;
  assign chunk_pass = chunk_take && !chunk_i.first && (pass_q || bound_end);

  assign skip_valid_o = chunk_pass && !chunk_i.drop;
  assign skip_tag_o = chunk_i.tag;

  assign row_data = hold_q[AxiDataWidth-1:0] << {lane_q, 3'b000};
  // The strobe of the whole row is registered with the row, and a boundary only
  // clears the bytes past it. The decode of the row size then stays off the
  // buffer write data.
  assign bound_reach = HoldCountWidth'(lane_q) + bound_q;
  for (genvar b = 0; b < AxiStrbWidth; b++) begin : gen_bound_strb
    assign bound_strb[b] = !bound_active_q || (HoldCountWidth'(b) < bound_reach);
  end
  assign row_strb = strb_full_q & bound_strb;

  // NEXT ROW
  assign load_lane = chunk_i.drop ? '0 : chunk_i.addr[LaneWidth-1:0];
  assign load_room = (LaneWidth + 1)'(AxiStrbWidth) - {1'b0, load_lane};
  assign load_bytes = ({4'b0, load_room} < chunk_i.len) ? load_room : (LaneWidth + 1)'(chunk_i.len);
  assign next_left = ck_left_q - chunk_len_t'(row_bytes_q);
  assign next_bytes = (next_left > chunk_len_t'(AxiStrbWidth)) ? (LaneWidth + 1)'(AxiStrbWidth)
                                                               : (LaneWidth + 1)'(next_left);

  // Row strobes are compared per byte from the chunk and the count left, so
  // they do not wait for the byte count select.
  assign load_from = {AxiStrbWidth{1'b1}} << load_lane;

  for (genvar b = 0; b < AxiStrbWidth; b++) begin : gen_row_strb
    assign load_strb[b] = load_from[b] && (10'(b) < 10'(load_lane) + 10'(chunk_i.len));
    assign next_strb[b] = chunk_len_t'(b) < next_left;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_valid_q  <= 1'b0;
      ck_q        <= '0;
      ck_left_q   <= '0;
      ck_rows_q   <= '0;
      lane_q      <= '0;
      row_bytes_q <= '0;
      strb_full_q <= '0;
      last_row_q  <= 1'b0;
    end else if (chunk_ready_o) begin
      ck_valid_q  <= chunk_valid_i && !chunk_pass;
      ck_q        <= chunk_i;
      ck_left_q   <= chunk_i.len;
      ck_rows_q   <= '0;
      lane_q      <= load_lane;
      row_bytes_q <= load_bytes;
      strb_full_q <= load_strb;
      last_row_q  <= chunk_i.len <= {4'b0, load_room};
    end else if (row_fire) begin
      ck_left_q <= next_left;
      ck_rows_q <= ck_rows_q + 1'b1;
      lane_q <= '0;
      row_bytes_q <= next_bytes;
      strb_full_q <= next_strb;
      last_row_q <= next_left <= chunk_len_t'(AxiStrbWidth);
    end
  end

  // HOLD REGISTER
  // The held bytes and the beat are shifted apart, and the beat goes straight
  // to where it lands after the row is taken out. Every shift is steered by
  // flip-flops or a short sum of them, and row_fire and beat_fire only select
  // at the end, so the beat data and its handshake pass through one shifter.
  logic [HoldCountWidth-1:0] count_full_row;  // row taken whole
  logic [HoldCountWidth-1:0] count_full_row_beat;
  logic [HoldCountWidth-1:0] count_beat;
  logic [HoldCountWidth-1:0] beyond_beat;
  logic [HoldCountWidth-1:0] count_after_row;
  logic [HoldCountWidth-1:0] count_after_row_beat;
  logic [HoldCountWidth-1:0] count_next;
  logic                      take_bound_q;  // the boundary cuts the row short
  logic [HoldCountWidth-1:0] place_full_q;  // beat position after a whole row
  logic [       LaneWidth:0] row_shift_q;  // copy of row_bytes_q for the shifter
  logic [HoldCountWidth-1:0] bound_shift_q;  // copy of bound_q for the shifter
  logic [       LaneWidth:0] row_bytes_next;
  logic                      bound_active_next;
  logic [HoldCountWidth-1:0] bound_next;
  logic [   BeatBytes*8-1:0] beat_mask;
  logic [   HoldBytes*8-1:0] beat_bits;
  logic [   HoldBytes*8-1:0] beat_at_count;
  logic [   HoldBytes*8-1:0] beat_after_full_row;
  logic [   HoldBytes*8-1:0] beat_after_bound;
  logic [   HoldBytes*8-1:0] beat_at_row;
  logic [   HoldBytes*8-1:0] hold_after_row;
  logic [   HoldBytes*8-1:0] hold_next;
  // The shifter takes its own copy of the hold count, kept apart from the count
  // arithmetic. Without the keep, synthesis joins the two registers and the
  // shift fan-out lands on the row check and the room compare.
  (* keep *)
  logic [HoldCountWidth-1:0] shift_count_q;

  // Shifts
  assign beat_mask = (LinkDataWidth)'((65'd1 << {beat_bytes, 3'b000}) - 65'd1);
  assign beat_bits = (HoldBytes * 8)'(din_beat_i.data & beat_mask);
  assign beat_at_count = beat_bits << {shift_count_q, 3'b000};
  assign beat_after_full_row = beat_bits << {place_full_q, 3'b000};
  assign beat_after_bound = beat_bits << {beyond_q, 3'b000};

  // Both row shifts are built, and a registered boundary compare picks one.
  assign hold_after_row = take_bound_q ? hold_q >> {bound_shift_q, 3'b000}
                                       : hold_q >> {row_shift_q, 3'b000};
  assign beat_at_row = take_bound_q ? beat_after_bound : beat_after_full_row;

  // Bytes above the count are kept at zero, so the new beat can be ORed in.
  always_comb begin
    case ({
      row_hold_q, beat_fire
    })
      2'b11:   hold_next = hold_after_row | beat_at_row;
      2'b10:   hold_next = hold_after_row;
      2'b01:   hold_next = hold_q | beat_at_count;
      default: hold_next = hold_q;
    endcase
  end

  // Count candidates
  // A row cut short by the boundary leaves exactly the bytes past it, which
  // beyond_q counts, so no candidate waits for the take select.
  assign count_full_row = hold_count_q - HoldCountWidth'(row_bytes_q);
  assign count_full_row_beat = count_full_row + HoldCountWidth'(beat_bytes);
  assign count_beat = hold_count_q + HoldCountWidth'(beat_bytes);
  assign beyond_beat = beyond_q + HoldCountWidth'(beat_bytes);
  assign count_after_row = take_bound_q ? beyond_q : count_full_row;
  assign count_after_row_beat = take_bound_q ? beyond_beat : count_full_row_beat;

  always_comb begin
    case ({
      row_fire, beat_fire
    })
      2'b11:   count_next = count_after_row_beat;
      2'b10:   count_next = count_after_row;
      2'b01:   count_next = count_beat;
      default: count_next = hold_count_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= '0;
      hold_count_q  <= '0;
      shift_count_q <= '0;
    end else if (row_hold_q || beat_fire) begin
      hold_q        <= hold_next;
      hold_count_q  <= count_next;
      shift_count_q <= count_next;
    end
  end

  // Boundary
  // A row that does not reach the boundary takes row_bytes_q whole.
  always_comb begin
    bound_active_next = bound_active_q;
    bound_next = bound_q;
    if (cut_fire) begin
      bound_active_next = 1'b1;
      bound_next = count_next;
    end else if (bound_end) begin
      bound_active_next = 1'b0;
      bound_next = '0;
    end else if (bound_active_q && row_fire) begin
      bound_next = bound_q - HoldCountWidth'(row_bytes_q);
    end
  end

  always_comb begin
    row_bytes_next = row_bytes_q;
    if (chunk_ready_o) begin
      row_bytes_next = load_bytes;
    end else if (row_fire) begin
      row_bytes_next = next_bytes;
    end
  end

  // Shift steering
  // The shifters read their own register copies, and the boundary compare and
  // the whole-row beat position are taken a cycle ahead, to keep the compare
  // and the subtraction off the hold register's wide selects.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_bound_q  <= 1'b0;
      bound_reach_q <= 1'b0;
      place_full_q  <= '0;
      row_shift_q   <= '0;
      bound_shift_q <= '0;
    end else begin
      take_bound_q  <= bound_active_next
                     && ({1'b0, bound_next} < {1'b0, HoldCountWidth'(row_bytes_next)});
      bound_reach_q <= bound_active_next
                     && ({1'b0, bound_next} <= {1'b0, HoldCountWidth'(row_bytes_next)});
      place_full_q <= count_next - HoldCountWidth'(row_bytes_next);
      row_shift_q <= row_bytes_next;
      bound_shift_q <= bound_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_active_q <= 1'b0;
      bound_q        <= '0;
      beyond_q       <= '0;
      pass_q         <= 1'b0;
    end else begin
      bound_active_q <= bound_active_next;
      bound_q        <= bound_next;
      if (cut_fire) begin
        beyond_q <= '0;
      end else if (bound_active_q && beat_fire) begin
        beyond_q <= beyond_beat;
      end
      if (chunk_take && chunk_i.first) begin
        pass_q <= 1'b0;
      end else if (bound_end) begin
        pass_q <= 1'b1;
      end
    end
  end

  // ROW AND ROOM CHECKS
  // The row check and the beat room are taken a cycle ahead for the next count.
  // Every count candidate is compared from registers, and chunk_ready_o,
  // row_fire, take_bound_q and beat_fire only select. A row size is the smaller
  // of two bounds, so the count is compared with each bound instead.
  localparam int unsigned NumCounts = 6;
  localparam int unsigned RoomMax = HoldBytes - BeatBytes;

  logic [HoldCountWidth-1:0] counts                                [NumCounts];
  logic [     NumCounts-1:0] new_enough;
  logic [     NumCounts-1:0] room;
  logic [               1:0] stay_enough;  // no row
  logic [               1:0] next_enough;  // next row of the chunk
  logic [               1:0] new_pair;
  logic [               1:0] room_pair;
  logic                      hold_enough_next;

  assign counts[0] = hold_count_q;
  assign counts[1] = count_beat;
  assign counts[2] = count_full_row;
  assign counts[3] = count_full_row_beat;
  assign counts[4] = beyond_q;
  assign counts[5] = beyond_beat;

  for (genvar i = 0; i < NumCounts; i++) begin : gen_checks
    assign new_enough[i] = ({1'b0, counts[i]} >= {1'b0, HoldCountWidth'(load_room)})
                         || (chunk_len_t'(counts[i]) >= chunk_i.len);
    assign room[i] = 32'(counts[i]) <= RoomMax;
  end

  for (genvar i = 0; i < 2; i++) begin : gen_row_checks
    assign stay_enough[i] = counts[i] >= HoldCountWidth'(row_bytes_q);
    assign next_enough[i] = (32'(counts[2+i]) >= AxiStrbWidth)
                          || (chunk_len_t'(counts[2+i]) >= next_left);
  end

  // Candidate picks
  always_comb begin
    if (!ck_valid_q) begin
      new_pair = new_enough[1:0];
    end else if (take_bound_q) begin
      new_pair = new_enough[5:4];
    end else begin
      new_pair = new_enough[3:2];
    end
    if (!row_fire) begin
      room_pair = room[1:0];
    end else if (take_bound_q) begin
      room_pair = room[5:4];
    end else begin
      room_pair = room[3:2];
    end
  end

  always_comb begin
    if (chunk_ready_o) begin
      hold_enough_next = new_pair[beat_fire];
    end else if (row_fire) begin
      hold_enough_next = next_enough[beat_fire];
    end else begin
      hold_enough_next = stay_enough[beat_fire];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_enough_q <= 1'b1;
      room_q        <= 1'b1;
    end else begin
      hold_enough_q <= hold_enough_next;
      room_q        <= room_pair[beat_fire];
    end
  end

  // WRITE BUFFER
  logic     [  BufPtrWidth-1:0] wr_ptr_q;
  logic     [  BufPtrWidth-1:0] rd_ptr_q;
  logic     [BufCountWidth-1:0] rows_avail_q;
  logic                         rows_avail_any_q;  // rows_avail_q is not zero
  logic                         rd_issue;
  logic                         rd_pending_q;
  wr_beat_t                     buf_wdata;
  wr_beat_t                     buf_rdata;
  logic     [  WCountWidth-1:0] w_count;
  logic     [BufCountWidth-1:0] rows_free_less;
  logic     [BufCountWidth-1:0] rows_free_more;
  logic     [BufCountWidth-1:0] rows_avail_less;
  logic     [BufCountWidth-1:0] rows_avail_more;

  assign buf_wdata.data = row_data;
  assign buf_wdata.strb = row_strb;

  mo_ram_2p #(
      .Width($bits(wr_beat_t)),
      .Depth(BufRows)
  ) u_buf_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_issue),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(buf_rdata),
      .wr_req_i (row_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(buf_wdata)
  );

  assign rows_free_less  = rows_free_q - 1'b1;
  assign rows_free_more  = rows_free_q + 1'b1;
  assign rows_avail_less = rows_avail_q - 1'b1;
  assign rows_avail_more = rows_avail_q + 1'b1;

  always_comb begin
    rows_free_any_next = rows_free_any_q;
    if (row_write && !rd_issue) begin
      rows_free_any_next = rows_free_q != BufCountWidth'(1);
    end else if (rd_issue && !row_write) begin
      rows_free_any_next = 1'b1;
    end
  end

  assign rd_issue = rows_avail_any_q && (32'(w_count) + 32'(rd_pending_q) < WFifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q         <= '0;
      rd_ptr_q         <= '0;
      rows_free_q      <= BufCountWidth'(BufRows);
      rows_free_any_q  <= 1'b1;
      rows_avail_q     <= '0;
      rows_avail_any_q <= 1'b0;
      rd_pending_q     <= 1'b0;
    end else begin
      rd_pending_q <= rd_issue;
      if (row_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end

      // Row counts step by one, so the steps are formed from registers and the
      // write and read only select them.
      rows_free_any_q <= rows_free_any_next;
      if (row_write && !rd_issue) begin
        rows_free_q      <= rows_free_less;
        rows_avail_q     <= rows_avail_more;
        rows_avail_any_q <= 1'b1;
      end else if (rd_issue && !row_write) begin
        rows_free_q      <= rows_free_more;
        rows_avail_q     <= rows_avail_less;
        rows_avail_any_q <= rows_avail_q != BufCountWidth'(1);
      end
    end
  end

  mo_fifo #(
      .data_t(wr_beat_t),
      .Depth (WFifoDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pending_q),
      .in_ready_o (w_in_ready),
      .in_data_i  (buf_rdata),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (w_count)
  );

  // BURST HAND-OFF
  localparam int unsigned BurstDepth = 8;

  data_wr_t burst_in;
  logic     burst_push;
  logic     burst_pop;

  assign burst_push = chunk_end && !ck_q.drop;
  assign burst_pop  = burst_valid_o && burst_ready_i;

  // The row handshake reads the queue room from its own register, which follows
  // the queue count, to keep the count compare off the hold register selects.
  always_comb begin
    burst_room_next = burst_room_q;
    if (burst_push && !burst_pop) begin
      burst_room_next = 32'(burst_count) != BurstDepth - 1;
    end else if (burst_pop && !burst_push) begin
      burst_room_next = 1'b1;
    end
  end

  // ROW HANDSHAKE
  // Each term of the row handshake is taken from its next state, so the
  // handshake that steers the hold register and the buffer is a flip-flop.
  logic ck_valid_next;
  logic drop_next;
  logic row_ready_next;

  assign ck_valid_next = chunk_ready_o ? chunk_valid_i && !chunk_pass : ck_valid_q;
  assign drop_next = chunk_ready_o ? chunk_i.drop : ck_q.drop;
  assign row_ready_next = ck_valid_next && (hold_enough_next || bound_active_next)
                        && (drop_next || (rows_free_any_next && burst_room_next));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_room_q <= 1'b1;
      row_ready_q  <= 1'b0;
      row_hold_q   <= 1'b0;
    end else begin
      burst_room_q <= burst_room_next;
      row_ready_q  <= row_ready_next;
      row_hold_q   <= row_ready_next;
    end
  end

  assign burst_in.tag  = ck_q.tag;
  assign burst_in.addr = ck_q.addr;
  assign burst_in.len  = ck_rows_q;

  mo_fifo #(
      .data_t(data_wr_t),
      .Depth (BurstDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_push),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_ready_i),
      .out_data_o (burst_o),
      .count_o    (burst_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); hold_range_a :
  assert property (32'(hold_count_q) <= HoldBytes);
  shift_count_a :
  assert property (shift_count_q == hold_count_q);
  room_a :
  assert property (room_q == (32'(hold_count_q) <= HoldBytes - BeatBytes));
  hold_enough_a :
  assert property (ck_valid_q |-> hold_enough_q == (hold_count_q >= HoldCountWidth'(row_bytes_q)));
  packet_end_a :
  assert property (packet_end == (beat_fire && (in_last_q || din_beat_i.last)));
  beat_last_a :
  assert property (beat_fire && in_left_q <= BeatLen |-> din_beat_i.last);
  in_last_a :
  assert property (in_active_q |-> in_last_q == (in_left_q <= BeatLen));
  bound_inside_a :
  assert property (bound_active_q |-> bound_q != '0 && bound_q <= hold_count_q);
  row_strb_a :
  assert property (ck_valid_q |-> row_strb == AxiStrbWidth'(((17'd1 << take) - 17'd1) << lane_q));
  take_inside_a :
  assert property (row_fire |-> take <= row_bytes_q && 32'(take) <= 32'(hold_count_q));
  cut_after_bound_a :
  assert property (cut_fire |-> !bound_active_q && !notice_q);
  cursor_window_a :
  assert property (pkt_ahead < PktIdxWidth'(4) || pkt_ahead > PktIdxWidth'(5));
  rows_range_a :
  assert property (32'(rows_free_q) + 32'(rows_avail_q) <= BufRows);
  rows_free_any_a :
  assert property (rows_free_any_q == (rows_free_q != '0));
  rows_avail_any_a :
  assert property (rows_avail_any_q == (rows_avail_q != '0));
  whole_row_a :
  assert property (row_fire && !chunk_end |-> take == row_bytes_q);
  hold_after_row_a :
  assert property (ck_valid_q |-> hold_after_row == hold_q >> {take, 3'b000});
  take_bound_a :
  assert property (ck_valid_q |-> take_bound_q == (bound_active_q
                                    && ({1'b0, bound_q} < {1'b0, HoldCountWidth'(row_bytes_q)})));
  shift_copies_a :
  assert property (ck_valid_q |-> row_shift_q == row_bytes_q && bound_shift_q == bound_q
                   && place_full_q == count_full_row);
  row_hold_a :
  assert property (row_hold_q == row_ready_q);
  bound_reach_a :
  assert property (ck_valid_q |-> bound_reach_q == (bound_active_q
                                     && bound_q <= HoldCountWidth'(row_bytes_q)));
  row_ready_a :
  assert property (row_ready_q == (ck_valid_q && (hold_enough_q || bound_active_q)
                                   && (ck_q.drop || (rows_free_any_q && burst_room_q))));
  burst_room_a :
  assert property (burst_room_q == burst_in_ready);
  beyond_a :
  assert property (bound_active_q |-> beyond_q == hold_count_q - bound_q);
  hold_clear_a :
  assert property (32'(hold_count_q) < HoldBytes |-> hold_q >> {hold_count_q, 3'b000} == '0);
  w_fifo_room_a :
  assert property (rd_pending_q |-> w_in_ready);
  burst_rows_a :
  assert property (row_write |-> 32'(ck_rows_q) < BurstBeats);
  hdr_stable_a :
  assert property (din_hdr_valid_i && !din_hdr_ready_o |=> din_hdr_valid_i && $stable(din_hdr_i));
`endif

endmodule
