// Data Out read path: read buffer reservation, reorder by row and byte packing.
module mo_dma_dout
  import mo_pkg::*;
  import mo_dma_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // RTT engine
    input  logic          dout_rd_valid_i,
    output logic          dout_rd_ready_o,
    input  dout_rd_req_t  dout_rd_i,
    output logic          dout_data_valid_o,
    output dout_rd_data_t dout_data_o,

    // Cursor
    output logic        creq_valid_o,
    input  logic        creq_ready_i,
    output cursor_req_t creq_o,
    input  logic        chunk_valid_i,
    output logic        chunk_ready_o,
    input  chunk_t      chunk_i,

    // Read channel
    output logic       data_req_valid_o,
    input  logic       data_req_ready_i,
    output data_rd_t   data_req_o,
    input  logic       data_beat_valid_i,
    input  data_beat_t data_beat_i,

    // Tag errors
    input  logic     [NumTags-1:0] dead_i,
    output logic                   dead_valid_o,
    output tag_t                   dead_tag_o,
    output logic                   err_valid_o,
    input  logic                   err_ready_i,
    output dma_err_t               err_o
);

  localparam int unsigned ReadCountWidth = ReadRowWidth + 1;
  localparam int unsigned HoldBytes = 32;
  localparam int unsigned HoldCountWidth = $clog2(HoldBytes + 1);
  localparam int unsigned RowCountWidth = BeatIdxWidth + 1;

  typedef struct packed {
    tag_t                 tag;
    read_row_t            base;
    logic [LaneWidth-1:0] lane;
    chunk_len_t           len;
    logic                 drop;
    logic                 first;
    logic                 last;
  } plan_t;

  // Occupancy is not needed, each queue's own ready throttles it.
  // verilator lint_off UNUSEDSIGNAL
  logic         [2:0] req_count;
  logic         [3:0] plan_count;
  // Offsets of one tag are contiguous, so the cursor position stands for the offset.
  dout_rd_req_t       req_head;
  dout_rd_req_t       req_pick;
  // verilator lint_on UNUSEDSIGNAL

  // REQUEST QUEUE
  // A request skips the queue when it is empty, which takes a cycle off the
  // way to the first read of a new grant.
  logic               queue_valid;
  logic               bypass;

  assign bypass = !queue_valid;

  mo_fifo #(
      .data_t(dout_rd_req_t),
      .Depth (4)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dout_rd_valid_i && !(bypass && creq_ready_i)),
      .in_ready_o (dout_rd_ready_o),
      .in_data_i  (dout_rd_i),
      .out_valid_o(queue_valid),
      .out_ready_i(creq_ready_i),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  assign creq_valid_o  = queue_valid || (dout_rd_valid_i && dout_rd_ready_o);
  assign req_pick      = queue_valid ? req_head : dout_rd_i;
  assign creq_o.tag    = req_pick.tag;
  assign creq_o.length = req_pick.length;
  assign creq_o.resp   = 1'b0;

  // RESERVATION
  logic      [ RowCountWidth-1:0] chunk_rows;
  logic      [ReadCountWidth-1:0] free_rows_q;
  read_row_t                      alloc_row_q;
  logic                           plan_ready;
  logic                           plan_push;
  plan_t                          plan_in;
  logic                           rows_back;

  assign chunk_rows = RowCountWidth'((10'(chunk_i.addr[LaneWidth-1:0]) + 10'(chunk_i.len)
                                     + 10'(AxiStrbWidth - 1)) >> LaneWidth);

  // Read data always has a row waiting, so R is never held.
  assign data_req_valid_o = chunk_valid_i && !chunk_i.drop && plan_ready
                          && (free_rows_q >= ReadCountWidth'(chunk_rows));
  assign data_req_o.addr = chunk_i.addr;
  assign data_req_o.len = beat_idx_t'(chunk_rows - 1'b1);
  assign data_req_o.base = alloc_row_q;
  assign data_req_o.first = chunk_i.first;

  assign chunk_ready_o = chunk_i.drop ? plan_ready : data_req_ready_i;
  assign plan_push = chunk_valid_i && chunk_ready_o;

  assign plan_in.tag = chunk_i.tag;
  assign plan_in.base = alloc_row_q;
  assign plan_in.lane = chunk_i.drop ? '0 : chunk_i.addr[LaneWidth-1:0];
  assign plan_in.len = chunk_i.len;
  assign plan_in.drop = chunk_i.drop;
  assign plan_in.first = chunk_i.first;
  assign plan_in.last = chunk_i.last;

  // Both outcomes of a returned row are formed ahead, because rows_back comes
  // from the row pick late in the cycle.
  // The read handshake also comes late, so the chunk's rows are subtracted
  // ahead and the handshake only selects.
  logic                      rows_taken;
  logic [ReadCountWidth-1:0] free_less_chunk;
  logic [ReadCountWidth-1:0] free_after_take;
  logic [ReadCountWidth-1:0] free_after_back;

  assign rows_taken = data_req_valid_o && data_req_ready_i;
  assign free_less_chunk = free_rows_q - ReadCountWidth'(chunk_rows);
  assign free_after_take = rows_taken ? free_less_chunk : free_rows_q;
  assign free_after_back = rows_taken ? free_less_chunk + 1'b1 : free_rows_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_rows_q <= ReadCountWidth'(ReadBufRows);
      alloc_row_q <= '0;
    end else begin
      if (data_req_valid_o && data_req_ready_i) begin
        alloc_row_q <= alloc_row_q + read_row_t'(chunk_rows);
      end
      free_rows_q <= rows_back ? free_after_back : free_after_take;
    end
  end

  logic  plan_valid;
  logic  plan_pop;
  plan_t plan_head;

  // One entry per Data Out read ID. With the chunk in the row pick that is one
  // more than the IDs, so the IDs and not the queue bound the reads in flight.
  mo_fifo #(
      .data_t(plan_t),
      .Depth (DataReadIds)
  ) u_plan_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (plan_push),
      .in_ready_o (plan_ready),
      .in_data_i  (plan_in),
      .out_valid_o(plan_valid),
      .out_ready_i(plan_pop),
      .out_data_o (plan_head),
      .count_o    (plan_count)
  );

  // ROW FLAGS
  logic      [ ReadBufRows-1:0] row_valid_q;
  logic      [ ReadBufRows-1:0] row_err_q;

  // READ BUFFER
  logic                         rd_req;
  read_row_t                    rd_row;
  logic      [AxiDataWidth-1:0] rd_data;

  mo_ram_2p #(
      .Width(AxiDataWidth),
      .Depth(ReadBufRows)
  ) u_buf_ram (
      .clk_i    (clk_i),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_row),
      .rd_data_o(rd_data),
      .wr_req_i (data_beat_valid_i),
      .wr_addr_i(data_beat_i.row),
      .wr_data_i(data_beat_i.data)
  );

  // ROW PICK
  logic                          cur_valid_q;
  // The chunk length is copied into its own counter.
  // verilator lint_off UNUSEDSIGNAL
  plan_t                         cur_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                          first_row_q;  // the pick is at the chunk's first row
  chunk_len_t                    cur_left_q;
  read_row_t                     rd_row_q;
  logic       [     LaneWidth:0] pick_room_q;
  logic       [   LaneWidth+1:0] room_ahead_q;  // pick_room_q plus a whole row
  logic                          fits_q;  // cur_left_q fits in the row at the pick
  logic       [     LaneWidth:0] pick_bytes;
  logic       [AxiStrbWidth-1:0] pick_keep;
  logic                          pick_ready;
  logic                          pick_err;
  logic                          pick_new_req;
  logic                          pick_gate;
  logic                          pick_report;
  logic                          cur_dead_q;  // dead flag of the chunk's tag, a cycle old
  logic                          pick_fire;
  logic                          pick_chunk_end;

  logic                          r1_valid_q;
  logic       [     LaneWidth:0] r1_bytes_q;
  logic       [AxiStrbWidth-1:0] r1_keep_q;  // r1_bytes_q as a byte mask
  logic                          r1_zero_q;
  logic                          r1_err_q;
  logic                          r1_last_q;
  logic                          r1_land_q;
  logic       [AxiDataWidth-1:0] r1_land_data_q;
  logic       [AxiDataWidth-1:0] r1_data;

  logic                          tail_q;
  logic                          emit_last;

  // A beat that lands on the row the pick waits for is taken straight from the
  // read channel, which saves the buffer write and read on the first beat of a read.
  logic                          land_hit;
  logic                          land_take;
  logic                          land_clear_q;
  read_row_t                     land_row_q;

  // ROW LOOKUP AHEAD
  // The flags of the row the pick waits for are looked up a cycle ahead, for each
  // row it can move to, so the pick and the plan queue pop start from flip-flops.
  // A beat never lands on the row that a pick clears, so the next flags of every
  // candidate are known without the pick. The one exception is a next chunk that
  // is a drop or not there, whose row can be the one being cleared. Its flags
  // are never read, and the next load looks them up again.
  logic                          row_hit_q;  // row_valid_q of rd_row_q
  logic                          row_hit_err_q;  // row_err_q of rd_row_q
  read_row_t                     step_row;
  read_row_t                     step_row_q;  // rd_row_q plus one
  logic                          stay_valid;
  logic                          stay_err;
  logic                          step_valid;
  logic                          step_err;
  logic                          base_valid;
  logic                          base_err;

  assign rd_row = rd_row_q;
  assign land_hit = data_beat_valid_i && (data_beat_i.row == rd_row_q);
  assign pick_bytes = fits_q ? (LaneWidth + 1)'(cur_left_q) : pick_room_q;

  always_comb begin
    for (int i = 0; i < AxiStrbWidth; i++) begin
      pick_keep[i] = (LaneWidth + 1)'(i) < pick_bytes;
    end
  end

  assign pick_ready = cur_valid_q && (cur_q.drop || row_hit_q || land_hit);
  assign pick_err = !cur_q.drop && (row_hit_q ? row_hit_err_q : data_beat_i.err);
  assign pick_new_req = cur_q.first && first_row_q;

  // A new request starts only once the old one has left the packer, so beats
  // never mix two requests.
  assign pick_gate = !pick_new_req || (!r1_valid_q && (!tail_q || emit_last));
  assign pick_report = pick_err && !cur_dead_q;
  assign pick_fire = pick_ready && pick_gate && (!pick_report || err_ready_i);
  assign pick_chunk_end = pick_fire && fits_q;
  assign plan_pop = !cur_valid_q || pick_chunk_end;
  assign land_take = pick_fire && !cur_q.drop && !row_hit_q;
  assign rd_req = pick_fire && !cur_q.drop && row_hit_q;
  assign rows_back = pick_fire && !cur_q.drop;

  assign err_valid_o = pick_ready && pick_gate && pick_report;
  assign err_o.tag = cur_q.tag;
  assign err_o.code = ErrAxiData;
  assign err_o.info = 16'(rd_row);
  assign dead_valid_o = err_valid_o && err_ready_i;
  assign dead_tag_o = cur_q.tag;

  // The room of the row at the pick and the chunk end compare are formed a
  // cycle ahead, so plan_pop, which enables every pick register, only waits for
  // the handshake. A pick that is not the chunk's last takes the whole room.
  logic [LaneWidth-1:0] load_lane;
  logic [  LaneWidth:0] load_room;

  assign load_lane = plan_head.lane;
  assign load_room = (LaneWidth + 1)'(AxiStrbWidth) - {1'b0, load_lane};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_q        <= '0;
      first_row_q  <= 1'b1;
      rd_row_q     <= '0;
      step_row_q   <= read_row_t'(1);
      cur_left_q   <= '0;
      pick_room_q  <= (LaneWidth + 1)'(AxiStrbWidth);
      room_ahead_q <= (LaneWidth + 2)'(2 * AxiStrbWidth);
      fits_q       <= 1'b1;
    end else if (plan_pop) begin
      cur_valid_q  <= plan_valid;
      cur_q        <= plan_head;
      first_row_q  <= 1'b1;
      rd_row_q     <= plan_head.base;
      step_row_q   <= plan_head.base + 1'b1;
      cur_left_q   <= plan_head.len;
      pick_room_q  <= load_room;
      room_ahead_q <= (LaneWidth + 2)'(2 * AxiStrbWidth) - (LaneWidth + 2)'(load_lane);
      fits_q       <= plan_head.len <= chunk_len_t'(load_room);
    end else if (pick_fire) begin
      first_row_q  <= 1'b0;
      rd_row_q     <= rd_row_q + 1'b1;
      step_row_q   <= step_row_q + 1'b1;
      cur_left_q   <= cur_left_q - chunk_len_t'(pick_room_q);
      pick_room_q  <= (LaneWidth + 1)'(AxiStrbWidth);
      room_ahead_q <= (LaneWidth + 2)'(2 * AxiStrbWidth);
      fits_q       <= cur_left_q <= chunk_len_t'(room_ahead_q);
    end
  end

  assign step_row = step_row_q;
  assign stay_valid = row_valid_q[rd_row_q] || land_hit;
  assign stay_err = land_hit ? data_beat_i.err : row_err_q[rd_row_q];
  assign step_valid = row_valid_q[step_row] || (data_beat_valid_i && data_beat_i.row == step_row);
  assign step_err = (data_beat_valid_i && data_beat_i.row == step_row) ? data_beat_i.err
                                                                       : row_err_q[step_row];
  assign base_valid = row_valid_q[plan_head.base]
                    || (data_beat_valid_i && data_beat_i.row == plan_head.base);
  assign base_err = (data_beat_valid_i && data_beat_i.row == plan_head.base) ? data_beat_i.err
                                                                             : row_err_q[plan_head.base];

  // The dead flag is looked up a cycle ahead, for the same tag and for the next
  // chunk's tag. A flag set in that cycle is missed, so a second report of the
  // tag can reach the error arbiter, which passes only the first one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_dead_q <= 1'b0;
    end else if (plan_pop) begin
      cur_dead_q <= dead_i[TagIdxWidth'(plan_head.tag)];
    end else begin
      cur_dead_q <= dead_i[TagIdxWidth'(cur_q.tag)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_hit_q     <= 1'b0;
      row_hit_err_q <= 1'b0;
    end else if (plan_pop) begin
      row_hit_q     <= base_valid;
      row_hit_err_q <= base_err;
    end else if (pick_fire) begin
      row_hit_q     <= step_valid;
      row_hit_err_q <= step_err;
    end else begin
      row_hit_q     <= stay_valid;
      row_hit_err_q <= stay_err;
    end
  end

  // Every beat marks its row, even one the pick takes as it lands, and that
  // mark is cleared a cycle later. This keeps the pick handshake off the row
  // flags. The stale mark is never looked up, because the row belongs to no
  // pick or queued plan until it has been freed and reserved again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_clear_q <= 1'b0;
      land_row_q   <= '0;
    end else begin
      land_clear_q <= land_take;
      land_row_q   <= rd_row_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      row_err_q   <= '0;
    end else begin
      if (data_beat_valid_i) begin
        row_valid_q[data_beat_i.row] <= 1'b1;
        row_err_q[data_beat_i.row]   <= data_beat_i.err;
      end
      if (rd_req) begin
        row_valid_q[rd_row] <= 1'b0;
      end
      if (land_clear_q) begin
        row_valid_q[land_row_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_bytes_q <= '0;
      r1_keep_q  <= '0;
      r1_zero_q  <= 1'b0;
      r1_err_q   <= 1'b0;
      r1_last_q  <= 1'b0;
      r1_land_q  <= 1'b0;
    end else begin
      r1_valid_q <= pick_fire;
      r1_land_q  <= land_take;
      if (pick_fire) begin
        r1_bytes_q <= pick_bytes;
        r1_keep_q  <= pick_keep;
        r1_zero_q  <= cur_q.drop || pick_err;
        r1_err_q   <= cur_q.drop || pick_err;
        r1_last_q  <= cur_q.last && pick_chunk_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_beat_valid_i) begin
      r1_land_data_q <= data_beat_i.data;
    end
  end

  assign r1_data = r1_land_q ? r1_land_data_q : rd_data;

  // PACKER
  logic [   HoldBytes*8-1:0] hold_q;
  logic [HoldCountWidth-1:0] hold_count_q;
  logic                      err_q;
  logic                      emit;
  logic [HoldCountWidth-1:0] count_mid;
  logic [  AxiDataWidth-1:0] r1_mask;
  logic [   HoldBytes*8-1:0] r1_bits;
  logic [   HoldBytes*8-1:0] hold_kept;

  // The emit decision for a cycle is made at the end of the cycle before, from
  // the next count and tail flag, because the hold count steers every shifter
  // below and has a wide fan-out.
  logic                      emit_last_q;
  logic                      emit_q;
  logic [       LaneWidth:0] emit_bytes_q;
  logic [HoldCountWidth-1:0] count_mid_q;
  logic [HoldCountWidth-1:0] count_next;
  logic                      tail_next;
  logic                      last_next;
  logic                      emit_next;
  logic [HoldCountWidth-1:0] bytes_next;

  assign emit_last = emit_last_q;
  assign emit = emit_q;
  assign count_mid = count_mid_q;

  assign count_next = (emit || r1_valid_q)
                    ? count_mid + (r1_valid_q ? HoldCountWidth'(r1_bytes_q) : '0) : hold_count_q;
  assign tail_next = (tail_q && !emit_last) || (r1_valid_q && r1_last_q);
  assign last_next = tail_next && (count_next <= HoldCountWidth'(AxiStrbWidth));
  assign emit_next = (count_next >= HoldCountWidth'(AxiStrbWidth)) || last_next;
  assign bytes_next = last_next ? count_next : (emit_next ? HoldCountWidth'(AxiStrbWidth) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_last_q  <= 1'b0;
      emit_q       <= 1'b0;
      emit_bytes_q <= '0;
      count_mid_q  <= '0;
    end else begin
      emit_last_q  <= last_next;
      emit_q       <= emit_next;
      emit_bytes_q <= (LaneWidth + 1)'(bytes_next);
      count_mid_q  <= count_next - bytes_next;
    end
  end

  // The read channel has already moved a chunk's first byte to lane 0.
  always_comb begin
    for (int i = 0; i < AxiStrbWidth; i++) begin
      r1_mask[8*i+:8] = {8{r1_keep_q[i]}};
    end
  end

  assign r1_bits   = (r1_valid_q && !r1_zero_q) ? (HoldBytes * 8)'(r1_data & r1_mask) : '0;

  // Bytes above the count are held at zero, which lets the new row be ORed in
  // and lets every emit drop the whole low row. A short last emit leaves only
  // zeros behind it, so no shift or mask waits on the emitted byte count.
  assign hold_kept = emit ? {AxiDataWidth'(0), hold_q[HoldBytes*8-1:AxiDataWidth]} : hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= '0;
      hold_count_q <= '0;
      tail_q       <= 1'b0;
      err_q        <= 1'b0;
    end else begin
      if (emit || r1_valid_q) begin
        hold_q <= hold_kept | (r1_bits << {count_mid[LaneWidth-1:0], 3'b000});
      end
      hold_count_q <= count_next;
      tail_q <= tail_next;
      err_q <= (err_q && !emit_last) || (r1_valid_q && r1_err_q);
    end
  end

  // OUTPUT
  logic          out_valid_q;
  dout_rd_data_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      out_valid_q <= emit;
      if (emit) begin
        out_q.data   <= err_q ? '0 : hold_q[AxiDataWidth-1:0];
        out_q.nbytes <= 5'(emit_bytes_q);
        out_q.last   <= emit_last;
        out_q.err    <= err_q;
      end
    end
  end

  assign dout_data_valid_o = out_valid_q;
  assign dout_data_o       = out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); emit_ahead_a :
  assert property (emit_q == ((hold_count_q >= HoldCountWidth'(AxiStrbWidth))
                              || (tail_q && hold_count_q <= HoldCountWidth'(AxiStrbWidth)))
                   && count_mid_q == hold_count_q - emit_bytes_q);
  hold_range_a :
  assert property (32'(hold_count_q) < HoldBytes);
  hold_clean_a :
  assert property ((hold_q >> {hold_count_q, 3'b000}) == '0);
  count_mid_range_a :
  assert property (32'(count_mid_q) < AxiStrbWidth);
  emit_size_a :
  assert property (emit_q |-> HoldCountWidth'(emit_bytes_q)
                              == (emit_last_q ? hold_count_q : HoldCountWidth'(AxiStrbWidth)));
  free_range_a :
  assert property (32'(free_rows_q) <= ReadBufRows);
  land_free_row_a :
  assert property (data_beat_valid_i |-> !row_valid_q[data_beat_i.row]);
  land_clear_far_a :
  assert property (land_clear_q |-> land_row_q != rd_row_q && land_row_q != step_row_q
                   && (!plan_valid || plan_head.drop || land_row_q != plan_head.base)
                   && (!data_beat_valid_i || data_beat_i.row != land_row_q));
  row_hit_a :
  assert property (cur_valid_q && !cur_q.drop |-> row_hit_q == row_valid_q[rd_row_q]);
  row_hit_err_a :
  assert property (cur_valid_q && !cur_q.drop && row_hit_q |-> row_hit_err_q == row_err_q[rd_row_q]);
  pick_ahead_a :
  assert property (cur_valid_q |-> fits_q == (cur_left_q <= chunk_len_t'(pick_room_q))
                   && pick_room_q == (LaneWidth + 1)'(AxiStrbWidth)
                                     - (first_row_q ? (LaneWidth + 1)'(cur_q.lane) : '0)
                   && room_ahead_q == (LaneWidth + 2)'(pick_room_q) + (LaneWidth + 2)'(AxiStrbWidth));
  step_row_a :
  assert property (step_row_q == rd_row_q + 1'b1);
  cur_dead_a :
  assert property (cur_valid_q && cur_dead_q |-> dead_i[TagIdxWidth'(cur_q.tag)]);
  row_pick_clear_a :
  assert property (rd_req |-> !data_beat_valid_i || data_beat_i.row != rd_row_q);
  tail_nonempty_a :
  assert property (tail_q |-> hold_count_q != '0);
  chunk_rows_a :
  assert property (chunk_valid_i && !chunk_i.drop |-> 32'(chunk_rows) <= BurstBeats);
  data_req_stable_a :
  assert property (data_req_valid_o && !data_req_ready_i |=> data_req_valid_o && $stable(
      data_req_o
  ));
`endif

endmodule
