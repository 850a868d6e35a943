// Framer that stores upper packets in the replay buffer and cuts them into frames.
module mo_link_framer
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and link state
    input bytes_t max_payload_i,
    input logic link_up_i,
    input logic flush_i,
    input logic run_i,  // upper side out of reset

    // Upper transmit stream
    input  logic [WordWidth-1:0] up_data_i,
    input  logic [KeepWidth-1:0] up_keep_i,
    input  logic                 up_last_i,
    input  logic                 up_valid_i,
    output logic                 up_ready_o,

    // Replay buffer writes
    output logic                    buf_wr_o,
    output logic [BufAddrWidth-1:0] buf_wr_addr_o,
    output logic [   WordWidth-1:0] buf_wr_data_o,

    // Closed frames to the sender
    output logic                      push_valid_o,
    input  logic                      push_ready_i,
    output logic   [BufAddrWidth-1:0] push_addr_o,
    output bytes_t                    push_bytes_o,
    output logic                      push_first_o,
    output logic                      push_last_o,

    // Acknowledged frames back from the sender
    input logic         free_valid_i,
    input frame_words_t free_words_i,

    output link_events_t events_o
);

  localparam int unsigned UsedWidth = BufAddrWidth + 1;
  localparam logic [UsedWidth-1:0] FullCount = UsedWidth'(Cfg.BufWords);
  localparam logic [BufAddrWidth-1:0] LastAddr = BufAddrWidth'(Cfg.BufWords - 1);
  localparam int unsigned FramesWidth = $clog2(Cfg.TableDepth + 1);
  localparam logic [FramesWidth-1:0] TableFull = FramesWidth'(Cfg.TableDepth);

  typedef logic [BufAddrWidth-1:0] addr_t;
  typedef logic [UsedWidth-1:0] used_t;
  typedef logic [FramesWidth-1:0] frames_t;

  // STATE
  addr_t              wr_ptr_q;
  used_t              used_q;
  frame_words_t       frame_words_q;  // words already in the open frame
  addr_t              frame_addr_q;
  logic               frame_first_q;
  logic               in_packet_q;
  logic               discard_q;
  frame_words_t       close_index_q;  // word index that fills MAX_PAYLOAD
  logic               push_valid_q;
  addr_t              push_addr_q;
  bytes_t             push_bytes_q;
  logic               push_first_q;
  logic               push_last_q;
  logic               discard_event_q;
  frames_t            frames_q;  // closed and not yet freed

  logic               full;
  logic               table_blocked;
  logic               push_blocked;
  logic               accept;
  logic               write;
  logic               close;
  logic               push_done;
  logic               end_packet;
  logic               rewind;
  logic         [3:0] last_bytes;
  logic         [3:0] beat_bytes;
  logic         [7:0] byte_mask;
  used_t              used_add;
  used_t              used_sub;

  // UPPER HANDSHAKE
  assign full = (used_q == FullCount);
  assign push_blocked = push_valid_q && !push_ready_i;

  // A frame starts only while the table has room for it next to every frame
  // already closed, so a closed frame never waits outside the table.
  assign table_blocked = (frame_words_q == '0) && (frames_q == TableFull);

  // A cut packet is drained at full rate with nothing written, whatever the buffer holds.
  always_comb begin
    if (!run_i) begin
      up_ready_o = 1'b0;
    end else if (discard_q) begin
      up_ready_o = 1'b1;
    end else begin
      up_ready_o = !full && !table_blocked && !push_blocked && (in_packet_q || link_up_i);
    end
  end

  assign accept = up_valid_i && up_ready_o;
  assign write = accept && !discard_q && !flush_i;
  assign close = up_last_i || (frame_words_q == close_index_q);
  assign push_done = push_valid_q && push_ready_i;

  // PACKET ENDED UPSTREAM
  // The upper side was reset inside a packet. Its open frame is taken back
  // from the replay buffer, and frames already closed go out as usual.
  assign end_packet = !run_i && in_packet_q;
  assign rewind = end_packet && (frame_words_q != '0);

  // LAST BEAT LENGTH
  // A keep of zero on a last beat carries eight bytes.
  always_comb begin
    last_bytes = 4'd8;
    for (int i = 0; i < KeepWidth; i++) begin
      if (up_keep_i[i]) begin
        last_bytes = 4'(i + 1);
      end
    end
  end

  assign beat_bytes = up_last_i ? last_bytes : 4'd8;

  always_comb begin
    for (int i = 0; i < KeepWidth; i++) begin
      byte_mask[i] = (4'(i) < beat_bytes);
    end
  end

  always_comb begin
    for (int i = 0; i < KeepWidth; i++) begin
      buf_wr_data_o[i*8+:8] = byte_mask[i] ? up_data_i[i*8+:8] : 8'h00;
    end
  end

  assign buf_wr_o = write;
  assign buf_wr_addr_o = wr_ptr_q;

  // WORDS IN USE
  // A rewind takes no beat, so it never meets a write.
  assign used_add = rewind ? used_q - used_t'(frame_words_q) : used_q + used_t'(write);
  assign used_sub = free_valid_i ? used_t'(free_words_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      used_q   <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      used_q   <= '0;
    end else begin
      if (write) begin
        wr_ptr_q <= (wr_ptr_q == LastAddr) ? '0 : wr_ptr_q + 1'b1;
      end else if (rewind) begin
        wr_ptr_q <= frame_addr_q;
      end
      used_q <= used_add - used_sub;
    end
  end

  // FRAMES IN USE
  // Frames are counted from their close to their free pulse, which trails the
  // sender by a cycle, so the count never reads below the table.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
    end else if (flush_i) begin
      frames_q <= '0;
    end else if (write && close && !free_valid_i) begin
      frames_q <= frames_q + 1'b1;
    end else if (!(write && close) && free_valid_i) begin
      frames_q <= frames_q - 1'b1;
    end
  end

  // OPEN FRAME AND PACKET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_words_q <= '0;
      frame_addr_q  <= '0;
      frame_first_q <= 1'b1;
      in_packet_q   <= 1'b0;
      discard_q     <= 1'b0;
      close_index_q <= '0;
    end else begin
      close_index_q <= max_payload_i[8:3] - 1'b1;
      if (accept) begin
        in_packet_q <= !up_last_i;
      end
      if (!run_i) begin
        in_packet_q <= 1'b0;
      end
      if (flush_i) begin
        frame_words_q <= '0;
        frame_addr_q  <= '0;
        frame_first_q <= 1'b1;
        discard_q     <= in_packet_q && run_i && !(accept && up_last_i);
      end else if (end_packet) begin
        frame_words_q <= '0;
        frame_first_q <= 1'b1;
        discard_q     <= 1'b0;
      end else if (discard_q) begin
        if (accept && up_last_i) begin
          discard_q <= 1'b0;
        end
      end else if (write) begin
        if (frame_words_q == '0) begin
          frame_addr_q <= wr_ptr_q;
        end
        if (close) begin
          frame_words_q <= '0;
          frame_first_q <= up_last_i;
        end else begin
          frame_words_q <= frame_words_q + 1'b1;
        end
      end
    end
  end

  // FRAME DESCRIPTOR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
    end else if (flush_i) begin
      push_valid_q <= 1'b0;
    end else if (write && close) begin
      push_valid_q <= 1'b1;
    end else if (push_done) begin
      push_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write && close) begin
      push_addr_q  <= (frame_words_q == '0) ? wr_ptr_q : frame_addr_q;
      push_bytes_q <= bytes_t'({frame_words_q, 3'b000}) + bytes_t'(beat_bytes);
      push_first_q <= frame_first_q;
      push_last_q  <= up_last_i;
    end
  end

  assign push_valid_o = push_valid_q;
  assign push_addr_o  = push_addr_q;
  assign push_bytes_o = push_bytes_q;
  assign push_first_o = push_first_q;
  assign push_last_o  = push_last_q;

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_event_q <= 1'b0;
    end else if (!run_i) begin
      discard_event_q <= in_packet_q && !discard_q;
    end else begin
      discard_event_q <= flush_i && in_packet_q && !discard_q;
    end
  end

  always_comb begin
    events_o = '0;
    events_o.tx_discard_packet = discard_event_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  up_stable_a :
  assert property (up_valid_i && !up_ready_o ##1 up_valid_i |-> $stable(
      {up_data_i, up_keep_i, up_last_i}
  ));
  push_stable_a :
  assert property (push_valid_o && !push_ready_i && !flush_i |=> push_valid_o && $stable(
      {push_addr_o, push_bytes_o, push_first_o, push_last_o}
  ));
  push_room_a :
  assert property (write && close |-> !push_valid_q || push_ready_i);

  // Buffer occupancy
  used_range_a :
  assert property (used_q <= FullCount);
  write_room_a :
  assert property (write |-> !full);
  free_covered_a :
  assert property (free_valid_i |-> used_t'(free_words_i) <= used_q);
  frames_range_a :
  assert property (frames_q <= TableFull);
  frames_freed_a :
  assert property (free_valid_i |-> frames_q != '0);
  frame_start_room_a :
  assert property (write && frame_words_q == '0 |-> frames_q != TableFull);
  free_size_a :
  assert property (free_valid_i |-> free_words_i != '0 && 32'(free_words_i) <= MaxFrameWords);

  // Frames
  push_bytes_range_a :
  assert property (push_valid_o |-> push_bytes_o != '0 && push_bytes_o <= MaxPayloadReset);
  frame_within_payload_a :
  assert property (write && !close |-> bytes_t'({frame_words_q + 1'b1, 3'b000}) < max_payload_i);
  no_write_when_down_a :
  assert property (write |-> link_up_i || in_packet_q);

  // Upper side in reset
  run_no_beat_a :
  assert property (!run_i |-> !up_ready_o && !write);
  run_ends_packet_a :
  assert property (!run_i |=> !in_packet_q && !discard_q && frame_words_q == '0 && frame_first_q);
  run_rewind_a :
  assert property (rewind && !flush_i |=> wr_ptr_q == $past(frame_addr_q));
  run_words_freed_a :
  assert property (end_packet && !flush_i |=> used_q == $past(
      used_q - used_t'(frame_words_q) - used_sub
  ));
  run_counted_a :
  assert property (end_packet && !discard_q |=> events_o.tx_discard_packet);
  run_open_frame_a :
  assert property (rewind |-> used_t'(frame_words_q) <= used_q);
`endif

endmodule
