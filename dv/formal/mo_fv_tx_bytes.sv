// Proof harness for Data Out bytes leaving the transmit builder against the segments it takes.
module mo_fv_tx_bytes
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag and byte offset, held for the whole trace
    input logic [$clog2(Cfg.NumTags)-1:0] watch_i,
    input len_t                           watch_offset_i,

    // Data Out segments and beats from the RTT engine
    input logic       dout_seg_valid_i,
    input dout_seg_t  dout_seg_i,
    input logic       dout_beat_valid_i,
    input dout_beat_t dout_beat_i,

    // Commands, their context and task management
    input logic                  cmd_go_valid_i,
    input tag_t                  cmd_go_tag_i,
    input logic                  ctx_rd_ready_i,
    input ctx_t                  ctx_rsp_i,
    input logic                  tm_req_valid_i,
    input tm_req_t               tm_req_i,
    input logic                  cmd_hold_i,
    input logic    [NumTags-1:0] cmd_drop_i,
    input logic    [NumTags-1:0] answered_i,
    input logic                  qry_grant_ready_i,
    input logic                  answer_ready_i,

    input logic link_tx_ready_i,

    // Marks the beat whose passage through the output register is followed
    input logic watch_beat_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned BeatCountWidth = 16;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  // verilator lint_off UNUSEDSIGNAL
  logic                     cmd_go_ready;
  logic                     tm_req_ready;
  logic                     cmd_sent_valid;
  tag_t                     cmd_sent_tag;
  logic                     cmd_done_valid;
  tag_t                     cmd_done_tag;
  logic                     cmd_done_dropped;
  tag_t                     ctx_rd_tag;
  logic                     answer_valid;
  answer_t                  answer;
  // verilator lint_on UNUSEDSIGNAL
  logic                     qry_grant_valid;
  grant_t                   qry_grant;
  logic [LinkDataWidth-1:0] link_data;
  logic [LinkKeepWidth-1:0] link_keep;
  logic                     link_last;
  logic                     link_valid;
  logic                     dout_seg_ready;
  logic                     dout_beat_ready;
  logic                     ctx_rd_valid;
  logic                     ctx_rsp_valid;

  // UNIT
  mo_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_go_valid_i    (cmd_go_valid_i),
      .cmd_go_ready_o    (cmd_go_ready),
      .cmd_go_tag_i      (cmd_go_tag_i),
      .ctx_rd_valid_o    (ctx_rd_valid),
      .ctx_rd_ready_i    (ctx_rd_ready_i),
      .ctx_rd_tag_o      (ctx_rd_tag),
      .ctx_rsp_valid_i   (ctx_rsp_valid),
      .ctx_rsp_i         (ctx_rsp_i),
      .dout_seg_valid_i  (dout_seg_valid_i),
      .dout_seg_ready_o  (dout_seg_ready),
      .dout_seg_i        (dout_seg_i),
      .dout_beat_valid_i (dout_beat_valid_i),
      .dout_beat_ready_o (dout_beat_ready),
      .dout_beat_i       (dout_beat_i),
      .tm_req_valid_i    (tm_req_valid_i),
      .tm_req_ready_o    (tm_req_ready),
      .tm_req_i          (tm_req_i),
      .cmd_hold_i        (cmd_hold_i),
      .cmd_drop_i        (cmd_drop_i),
      .answered_i        (answered_i),
      .cmd_sent_valid_o  (cmd_sent_valid),
      .cmd_sent_tag_o    (cmd_sent_tag),
      .cmd_done_valid_o  (cmd_done_valid),
      .cmd_done_tag_o    (cmd_done_tag),
      .cmd_done_dropped_o(cmd_done_dropped),
      .qry_grant_valid_o (qry_grant_valid),
      .qry_grant_ready_i (qry_grant_ready_i),
      .qry_grant_o       (qry_grant),
      .qry_open_o        (),
      .qry_open_tag_o    (),
      .answer_valid_o    (answer_valid),
      .answer_ready_i    (answer_ready_i),
      .answer_o          (answer),
      .link_tx_data_o    (link_data),
      .link_tx_keep_o    (link_keep),
      .link_tx_last_o    (link_last),
      .link_tx_valid_o   (link_valid),
      .link_tx_ready_i   (link_tx_ready_i),
      .run_i             (1'b1)
  );

  // RESET AND WATCHED BYTE
  logic     started_q = 1'b0;
  tag_idx_t watch_q;
  len_t     watch_offset_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_q        <= watch_i;
    watch_offset_q <= watch_offset_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q && watch_offset_i == watch_offset_q);
    end
  end

  // CONTEXT SRAM
  // Responses follow a read two cycles later, as in the tag allocator.
  logic [1:0] ctx_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_pipe_q <= '0;
    end else begin
      ctx_pipe_q <= {ctx_pipe_q[0], ctx_rd_valid && ctx_rd_ready_i};
    end
  end

  assign ctx_rsp_valid = ctx_pipe_q[1];

  // A Query write passed the descriptor check, so it is 1 to 65,536 bytes long.
  always_comb begin
    if (rst_ni && ctx_rsp_valid && ctx_rsp_i.kind == DescQuery && ctx_rsp_i.dir == DirWrite) begin
      assume (ctx_rsp_i.exp_len != '0 && ctx_rsp_i.exp_len <= len_t'(65536));
    end
  end

  // TASK MANAGEMENT REQUESTS
  logic    tm_wait_q;
  tm_req_t tm_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_wait_q <= 1'b0;
    end else begin
      tm_wait_q <= tm_req_valid_i && !tm_req_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    tm_held_q <= tm_req_i;
  end

  always_comb begin
    if (rst_ni && tm_wait_q) begin
      assume (tm_req_valid_i && tm_req_i == tm_held_q);
    end
  end

  // LOCAL GRANT
  // The RTT engine returns a local grant as one Query record of the granted tag,
  // offset and length, which is the only record marked as a Query.
  logic   lg_valid_q;
  grant_t lg_q;
  logic   qry_fire;

  assign qry_fire = qry_grant_valid && qry_grant_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lg_valid_q <= 1'b0;
    end else if (qry_fire) begin
      lg_valid_q <= 1'b1;
    end else if (dout_seg_valid_i && dout_seg_ready && dout_seg_i.query) begin
      lg_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qry_fire) begin
      lg_q <= qry_grant;
    end
  end

  always_comb begin
    if (rst_ni && dout_seg_valid_i) begin
      if (dout_seg_i.query) begin
        assume (lg_valid_q && dout_seg_i.tag == lg_q.tag && dout_seg_i.offset == lg_q.offset
                && dout_seg_i.length == lg_q.count);
      end else begin
        assume (!dout_seg_i.discard && !dout_seg_i.read_failed);
      end
    end
  end

  // SEGMENT CHANNEL
  // The RTT engine holds a segment and a beat until taken, and gives each taken
  // segment exactly ceil(length / 8) beats with last on the final one. A discard
  // record has no beats.
  logic       seg_wait_q;
  logic       beat_wait_q;
  dout_seg_t  seg_held_q;
  dout_beat_t beat_held_q;
  len_t       beats_left_q;
  logic       seg_fire;
  logic       beat_fire;

  assign seg_fire  = dout_seg_valid_i && dout_seg_ready;
  assign beat_fire = dout_beat_valid_i && dout_beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_wait_q   <= 1'b0;
      beat_wait_q  <= 1'b0;
      beats_left_q <= '0;
    end else begin
      seg_wait_q  <= dout_seg_valid_i && !dout_seg_ready;
      beat_wait_q <= dout_beat_valid_i && !dout_beat_ready;
      if (seg_fire) begin
        beats_left_q <= dout_seg_i.discard ? '0 : (dout_seg_i.length + len_t'(7)) >> 3;
      end else if (beat_fire) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    seg_held_q  <= dout_seg_i;
    beat_held_q <= dout_beat_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (seg_wait_q) begin
        assume (dout_seg_valid_i && dout_seg_i == seg_held_q);
      end
      if (beat_wait_q) begin
        assume (dout_beat_valid_i && dout_beat_i == beat_held_q);
      end
      if (dout_seg_valid_i) begin
        assume (dout_seg_i.length != '0 && dout_seg_i.length <= len_t'(65536)
                && {1'b0, dout_seg_i.offset} + {1'b0, dout_seg_i.length} <= {1'b0, MaxTransferBytes});
      end
      if (dout_beat_valid_i && beats_left_q != '0) begin
        assume (dout_beat_i.last == (beats_left_q == len_t'(1)));
      end
    end
  end

  // TAKEN SEGMENT
  // The last segment taken, and whether it holds the watched byte
  dout_seg_t seg_q;
  logic      seg_watch;
  len_t      seg_beats;
  len_t      watch_beat;
  logic      seg_sends;  // the taken segment goes on the link

  always_ff @(posedge clk_i) begin
    if (seg_fire) begin
      seg_q <= dout_seg_i;
    end
  end

  assign seg_watch = seg_q.tag == tag_t'(watch_q) && seg_q.offset <= watch_offset_q
                  && {1'b0, watch_offset_q} < {1'b0, seg_q.offset} + {1'b0, seg_q.length};

  assign seg_beats = (seg_q.length + len_t'(7)) >> 3;
  assign seg_sends = !(dout_seg_i.query && u_tx.seg_quiet);
  assign watch_beat = (watch_offset_q - seg_q.offset) >> 3;

  // BEAT MONITOR
  // Beats are counted as they enter the output register, and the register is proved
  // below to pass every beat on once, in order and unchanged. Each packet's header
  // gives type, tag, length and offset, and data beat k lane j then carries byte
  // offset + 8k + j when its keep bit is set. A Query Request carries the bytes
  // of its local grant, which starts at offset 0.
  logic              push_fire;
  link_beat_t        push_beat;
  beat_count_t       beat_q;
  logic        [5:0] type_q;
  tag_t              tag_q;
  len_t              len_q;
  len_t              off_q;
  len_t              rel;
  beat_count_t       data_beat;
  logic              watch_sent;
  len_t              len_beats;
  logic        [1:0] owed_q;  // segments taken holding the watched byte, less sends
  logic              data_type;
  len_t              pkt_off;

  assign push_fire = u_tx.push_fire;
  assign push_beat = u_tx.push_beat.beat;
  assign data_type = (type_q == UpiuDataOut) || (type_q == UpiuQueryReq);
  assign pkt_off = (type_q == UpiuQueryReq) ? '0 : off_q;
  assign rel = watch_offset_q - pkt_off;
  assign data_beat = beat_q - beat_count_t'(HeaderBeats);
  assign len_beats = (len_q + len_t'(7)) >> 3;
  assign watch_sent = push_fire && data_type && tag_q == tag_t'(watch_q)
                   && beat_q >= beat_count_t'(HeaderBeats) && rel[LenWidth-1:3] == len_t'(data_beat)
                   && push_beat.keep[rel[2:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (push_fire) begin
      beat_q <= push_beat.last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_fire && beat_q == 16'd0) begin
      type_q <= push_beat.data[5:0];
      tag_q  <= push_beat.data[31:24];
    end
    if (push_fire && beat_q == 16'd1) begin
      len_q <= push_beat.data[31:0];
    end
    if (push_fire && beat_q == 16'd2) begin
      off_q <= push_beat.data[31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 2'(seg_fire && seg_sends && dout_seg_i.tag == tag_t'(watch_q)
                            && dout_seg_i.offset <= watch_offset_q
                            && {1'b0, watch_offset_q}
                               < {1'b0, dout_seg_i.offset} + {1'b0, dout_seg_i.length})
                - 2'(watch_sent);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // The watched byte leaves once for every segment taken that holds it
      if (watch_sent) begin
        byte_per_segment : assert (owed_q != '0);
      end
      if (beat_fire) begin
        beat_after_segment : assert (beats_left_q != '0);
      end
      // A Data Out or Query Request packet carries exactly its declared length
      if (push_fire && beat_q >= 16'(HeaderBeats) && data_type) begin
        dout_length :
        assert (32'(data_beat) < len_beats
                && push_beat.last == (32'(data_beat) + 1 == len_beats)
                && push_beat.keep == (push_beat.last && len_q[2:0] != '0
                                      ? ~(8'hff << len_q[2:0]) : 8'hff));
      end
    end
  end

  // OUTPUT REGISTER ORDER
  // One pushed beat is followed with the number of beats ahead of it.
  logic             link_fire;
  logic             watch_push;
  logic       [1:0] held_q;  // beats pushed and not yet on the link
  logic             armed_q;
  logic             done_q;
  logic       [1:0] ahead_q;
  link_beat_t       watch_data_q;

  assign link_fire  = link_valid && link_tx_ready_i;
  assign watch_push = push_fire && watch_beat_i && !armed_q && !done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      armed_q <= 1'b0;
      done_q  <= 1'b0;
      ahead_q <= '0;
    end else begin
      held_q <= held_q + 2'(push_fire) - 2'(link_fire);
      if (watch_push) begin
        armed_q <= 1'b1;
        ahead_q <= held_q - 2'(link_fire);
      end else if (armed_q && link_fire) begin
        if (ahead_q == '0) begin
          armed_q <= 1'b0;
          done_q  <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_push) begin
      watch_data_q <= push_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Nothing reaches the link that was not pushed, and the followed beat keeps its place
      if (link_fire) begin
        link_pushed : assert (held_q != '0);
      end
      if (link_fire && armed_q && ahead_q == '0) begin
        link_in_order : assert ({link_data, link_keep, link_last} == watch_data_q);
      end
      link_held : assert (link_valid == (held_q != '0));
    end
  end

  // INVARIANTS
  // These tie the monitor and the channel counters to the packet state of the builder,
  // so the induction starts only from states that reset can reach.
  // The builder states are TxIdle (0), TxHeader (1), TxData (2), TxSink (3) and
  // TxEnd (4), and the packets Command (0), Data Out (1), Task Management (2) and
  // Query (3).
  logic            in_header;
  logic            in_dout_header;
  logic            in_data;
  logic            pkt_query;
  logic      [5:0] data_kind;
  upiu_hdr_t       hdr;
  upiu_hdr_t       park;
  logic      [7:0] keep_last;

  assign in_header = u_tx.state_q == 3'd1;
  assign pkt_query = u_tx.packet_q == 2'd3;
  assign in_dout_header = in_header && (u_tx.packet_q == 2'd1 || pkt_query);
  assign in_data = u_tx.state_q == 3'd2;
  assign data_kind = pkt_query ? UpiuQueryReq : UpiuDataOut;
  assign hdr = u_tx.hdr_q;
  assign park = u_tx.park_hdr_q;
  assign keep_last = (seg_q.length[2:0] == '0) ? 8'hff : ~(8'hff << seg_q.length[2:0]);

  always_comb begin
    if (rst_ni) begin
      state_known : assert (u_tx.state_q <= 3'd4);
      if (u_tx.state_q == 3'd0 || u_tx.state_q == 3'd4) begin
        idle_clear : assert (beat_q == '0 && beats_left_q == '0 && owed_q == '0);
      end
      if (u_tx.state_q == 3'd3) begin
        sink_clear : assert (beat_q == '0 && beats_left_q != '0 && owed_q == '0);
      end

      // Park and local grant
      if (u_tx.park_valid_q) begin
        park_header :
        assert (park.upiu_type == UpiuQueryReq && (u_tx.qry_grant_valid_q != lg_valid_q));
      end else begin
        park_empty : assert (!u_tx.qry_grant_valid_q && !lg_valid_q);
      end
      if (u_tx.qry_grant_valid_q) begin
        grant_from_park :
        assert (u_tx.qry_grant_q.tag == park.task_tag && u_tx.qry_grant_q.offset == '0
                && u_tx.qry_grant_q.count == park.seg_len);
      end
      if (lg_valid_q) begin
        grant_out_from_park :
        assert (lg_q.tag == park.task_tag && lg_q.offset == '0 && lg_q.count == park.seg_len);
      end
      if (in_header) begin
        header_beat :
        assert (u_tx.beat_q != '0 && beat_q == beat_count_t'(u_tx.beat_q)
                && type_q == hdr.upiu_type && tag_q == hdr.task_tag);
      end
      if (in_header && !in_dout_header) begin
        other_header :
        assert (hdr.upiu_type != UpiuDataOut && !(hdr.upiu_type == UpiuQueryReq
                && hdr.seg_len != '0) && beats_left_q == '0 && owed_q == '0);
      end
      if (in_dout_header) begin
        dout_header :
        assert (hdr.upiu_type == data_kind && hdr.task_tag == seg_q.tag
                && hdr.seg_len == seg_q.length && (pkt_query || hdr.word2 == seg_q.offset)
                && (!pkt_query || seg_q.offset == '0)
                && beats_left_q == seg_beats && u_tx.keep_last_q == keep_last
                && owed_q == 2'(seg_watch));
        if (u_tx.beat_q >= 2'd2) begin
          dout_header_len : assert (len_q == seg_q.length);
        end
        if (u_tx.beat_q == 2'd3 && !pkt_query) begin
          dout_header_off : assert (off_q == seg_q.offset);
        end
      end
      if (in_data) begin
        data_segment :
        assert ((u_tx.packet_q == 2'd1 || pkt_query) && beat_q >= beat_count_t'(HeaderBeats)
                && type_q == data_kind && tag_q == seg_q.tag
                && len_q == seg_q.length && (pkt_query || off_q == seg_q.offset)
                && (!pkt_query || seg_q.offset == '0)
                && 32'(data_beat) < seg_beats && beats_left_q == seg_beats - 32'(data_beat)
                && u_tx.keep_last_q == keep_last
                && owed_q == 2'(seg_watch && watch_beat >= 32'(data_beat)));
      end
      segment_size :
      assert (!(in_dout_header || in_data) || (seg_q.length != '0
              && seg_q.length <= len_t'(65536)
              && {1'b0, seg_q.offset} + {1'b0, seg_q.length} <= {1'b0, MaxTransferBytes}));

      // Output register. The run input is tied high, so nothing is drained.
      no_drain : assert (!u_tx.drain_q);
      register_count :
      assert (held_q == 2'(u_tx.main_valid_q) + 2'(u_tx.skid_valid_q)
              && (!u_tx.skid_valid_q || u_tx.main_valid_q)
              && u_tx.skid_sel_q == u_tx.skid_valid_q);
      if (armed_q) begin
        watch_held : assert (ahead_q < held_q);
        if (ahead_q == '0) begin
          watch_in_main : assert (u_tx.main_q.beat == watch_data_q);
        end else begin
          watch_in_skid : assert (u_tx.skid_q.beat == watch_data_q);
        end
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_sent : cover (watch_sent);
      cover_sent_later : cover (watch_sent && data_beat != '0 && off_q != '0);
      cover_sent_query : cover (watch_sent && type_q == UpiuQueryReq);
      cover_sink : cover (u_tx.state_q == 3'd3 && beat_fire);
      cover_link_behind : cover (link_fire && armed_q && ahead_q == '0 && held_q == 2'd2);
    end
  end

endmodule
