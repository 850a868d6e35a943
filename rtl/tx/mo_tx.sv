// Transmit builder that packs commands and Data Out segments onto the link stream.
module mo_tx
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands cleared to go
    input  logic cmd_go_valid_i,
    output logic cmd_go_ready_o,
    input  tag_t cmd_go_tag_i,

    // Context reads
    output logic ctx_rd_valid_o,
    input  logic ctx_rd_ready_i,
    output tag_t ctx_rd_tag_o,
    input  logic ctx_rsp_valid_i,
    input  ctx_t ctx_rsp_i,

    // Data Out segments
    input  logic       dout_seg_valid_i,
    output logic       dout_seg_ready_o,
    input  dout_seg_t  dout_seg_i,
    input  logic       dout_beat_valid_i,
    output logic       dout_beat_ready_o,
    input  dout_beat_t dout_beat_i,

    // Tag state and command events
    input  logic                   tm_req_valid_i,
    output logic                   tm_req_ready_o,
    input  tm_req_t                tm_req_i,
    input  logic                   cmd_hold_i,
    input  logic [Cfg.NumTags-1:0] cmd_drop_i,
    output logic                   cmd_sent_valid_o,
    output tag_t                   cmd_sent_tag_o,
    output logic                   cmd_done_valid_o,
    output tag_t                   cmd_done_tag_o,
    output logic                   cmd_done_dropped_o,

    // Link transmit stream
    output logic [LinkDataWidth-1:0] link_tx_data_o,
    output logic [LinkKeepWidth-1:0] link_tx_keep_o,
    output logic                     link_tx_last_o,
    output logic                     link_tx_valid_o,
    input  logic                     link_tx_ready_i
);

  assign tm_req_ready_o = 1'b0;

  localparam int unsigned CmdQueueDepth = 16;
  localparam int unsigned CtxDepth = 2;
  localparam int unsigned CmdCountWidth = $clog2(CmdQueueDepth + 1);
  localparam int unsigned CtxCountWidth = $clog2(CtxDepth + 1);
  localparam int unsigned TagIdxWidth = (Cfg.NumTags > 1) ? $clog2(Cfg.NumTags) : 1;
  localparam int unsigned BeatIdxWidth = $clog2(HeaderBeats);
  localparam logic [BeatIdxWidth-1:0] LastHeaderBeat = BeatIdxWidth'(HeaderBeats - 1);

  typedef struct packed {
    tag_t tag;
    ctx_t ctx;
  } cmd_entry_t;

  // Beat into the output register, with the command events it carries
  typedef struct packed {
    link_beat_t beat;
    logic       cmd_first;
    logic       cmd_last;
    tag_t       tag;
  } tx_beat_t;

  typedef enum logic [1:0] {
    TxIdle,
    TxHeader,
    TxData
  } tx_state_e;

  // COMMAND QUEUE AND CONTEXT PREFETCH
  logic                           queue_valid;
  logic                           queue_ready;
  tag_t                           queue_tag;
  // The credit keeps the context FIFOs from filling, so their readies are only asserted on.
  // verilator lint_off UNUSEDSIGNAL
  logic       [CmdCountWidth-1:0] queue_count;
  logic                           pend_in_ready;
  logic                           ctx_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                           ctx_credit;
  logic                           pend_valid;
  tag_t                           pend_tag;
  logic       [CtxCountWidth-1:0] pend_count;
  logic                           ctx_valid;
  cmd_entry_t                     ctx_entry;
  cmd_entry_t                     ctx_head;
  logic       [CtxCountWidth-1:0] ctx_count;
  logic                           pick_cmd;

  mo_fifo #(
      .data_t(tag_t),
      .Depth (CmdQueueDepth)
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_go_valid_i),
      .in_ready_o (cmd_go_ready_o),
      .in_data_i  (cmd_go_tag_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_tag),
      .count_o    (queue_count)
  );

  // A read is issued only with room for its response, so ctx_rsp never waits.
  assign ctx_credit = (pend_count + ctx_count) < CtxCountWidth'(CtxDepth);
  assign ctx_rd_valid_o = queue_valid && ctx_credit;
  assign ctx_rd_tag_o = queue_tag;
  assign queue_ready = ctx_rd_ready_i && ctx_credit;

  mo_fifo #(
      .data_t(tag_t),
      .Depth (CtxDepth)
  ) u_ctx_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctx_rd_valid_o && ctx_rd_ready_i),
      .in_ready_o (pend_in_ready),
      .in_data_i  (queue_tag),
      .out_valid_o(pend_valid),
      .out_ready_i(ctx_rsp_valid_i),
      .out_data_o (pend_tag),
      .count_o    (pend_count)
  );

  assign ctx_entry.tag = pend_tag;
  assign ctx_entry.ctx = ctx_rsp_i;

  mo_fifo #(
      .data_t(cmd_entry_t),
      .Depth (CtxDepth)
  ) u_ctx_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctx_rsp_valid_i),
      .in_ready_o (ctx_in_ready),
      .in_data_i  (ctx_entry),
      .out_valid_o(ctx_valid),
      .out_ready_i(pick_cmd),
      .out_data_o (ctx_head),
      .count_o    (ctx_count)
  );

  // HEADER BUILDERS
  upiu_hdr_t cmd_hdr;
  upiu_hdr_t dout_hdr;

  always_comb begin
    cmd_hdr = '0;
    cmd_hdr.task_tag = ctx_head.tag;
    case (ctx_head.ctx.kind)
      DescQuery: begin
        cmd_hdr.upiu_type = UpiuQueryReq;
        cmd_hdr.func = ctx_head.ctx.query_func;
        cmd_hdr.word1 = ctx_head.ctx.exp_len;
        {cmd_hdr.word5, cmd_hdr.word4, cmd_hdr.word3, cmd_hdr.word2} = ctx_head.ctx.opaque;
      end
      DescNop: begin
        cmd_hdr.upiu_type = UpiuNopOut;
        cmd_hdr.lun = ctx_head.ctx.lun;
      end
      default: begin
        cmd_hdr.upiu_type = UpiuCommand;
        cmd_hdr.flags[FlagRead] = (ctx_head.ctx.dir == DirRead);
        cmd_hdr.flags[FlagWrite] = (ctx_head.ctx.dir == DirWrite);
        cmd_hdr.lun = ctx_head.ctx.lun;
        cmd_hdr.word1 = ctx_head.ctx.exp_len;
        {cmd_hdr.word5, cmd_hdr.word4, cmd_hdr.word3, cmd_hdr.word2} = ctx_head.ctx.opaque;
      end
    endcase
  end

  always_comb begin
    dout_hdr = '0;
    dout_hdr.upiu_type = UpiuDataOut;
    dout_hdr.lun = dout_seg_i.lun;
    dout_hdr.task_tag = dout_seg_i.tag;
    dout_hdr.seg_len = dout_seg_i.length;
    dout_hdr.word2 = dout_seg_i.offset;
  end

  // PACKET ARBITER
  tx_state_e                     state_q;
  logic      [ BeatIdxWidth-1:0] beat_q;
  logic                          is_dout_q;
  logic                          last_dout_q;
  tag_t                          cur_tag_q;
  upiu_hdr_t                     hdr_q;
  logic      [LinkKeepWidth-1:0] keep_last_q;
  logic                          boundary;
  logic                          pick_dout;
  logic                          cmd_first_beat;
  logic                          header_last;
  logic                          prefer_dout;
  logic                          hdr_load;
  logic                          aborting_cur_q;
  logic                          drop;
  logic                          push_valid;
  logic                          push_ready;
  logic                          push_fire;
  tx_beat_t                      push_beat;
  logic                          packet_end;
  logic                          link_cmd_done;

  assign cmd_first_beat = (state_q == TxHeader) && !is_dout_q && (beat_q == '0);
  assign header_last = !is_dout_q && (beat_q == LastHeaderBeat);

  // The abort lookup is registered to keep it off the beat path, so an abort is seen
  // one cycle after it starts. A command whose abort starts in the cycle of its first
  // beat then goes out, as one whose abort comes a cycle later would.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_cur_q <= 1'b0;
    end else if (pick_cmd) begin
      aborting_cur_q <= cmd_drop_i[ctx_head.tag[TagIdxWidth-1:0]];
    end else begin
      aborting_cur_q <= cmd_drop_i[cur_tag_q[TagIdxWidth-1:0]];
    end
  end

  // A dropped command and a finished one would share cmd_done, so the drop waits a cycle.
  assign drop = cmd_first_beat && aborting_cur_q && !link_cmd_done;

  // Data Out and commands take turns when both wait.
  assign boundary = (state_q == TxIdle) || packet_end;
  assign prefer_dout = dout_seg_valid_i && (!ctx_valid || !last_dout_q);
  assign pick_dout = boundary && prefer_dout;
  assign pick_cmd = boundary && ctx_valid && !prefer_dout;
  assign dout_seg_ready_o = pick_dout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TxIdle;
      beat_q <= '0;
      is_dout_q <= 1'b0;
      last_dout_q <= 1'b0;
    end else if (pick_cmd || pick_dout) begin
      state_q <= TxHeader;
      beat_q <= '0;
      is_dout_q <= pick_dout;
      last_dout_q <= pick_dout;
    end else if (packet_end || drop) begin
      state_q <= TxIdle;
    end else if (state_q == TxHeader && push_fire) begin
      beat_q <= beat_q + 1'b1;
      if (beat_q == LastHeaderBeat) begin
        state_q <= TxData;
      end
    end
  end

  // The header register is only read in TxHeader, so it loads the preferred header
  // whenever it is not in use, and the wide load does not wait for the pick.
  assign hdr_load = (state_q != TxHeader) || (header_last && push_ready);

  always_ff @(posedge clk_i) begin
    if (hdr_load) begin
      hdr_q <= prefer_dout ? dout_hdr : cmd_hdr;
    end
    if (pick_cmd) begin
      cur_tag_q <= ctx_head.tag;
    end else if (pick_dout) begin
      cur_tag_q   <= dout_seg_i.tag;
      keep_last_q <= (dout_seg_i.length[2:0] == '0) ? '1 : ~(8'hff << dout_seg_i.length[2:0]);
    end
  end

  // BEAT SELECT
  always_comb begin
    push_valid = 1'b0;
    push_beat = '0;
    push_beat.tag = cur_tag_q;
    case (state_q)
      TxHeader: begin
        push_valid = !(cmd_first_beat && aborting_cur_q);
        push_beat.beat.data = hdr_q[LinkDataWidth*beat_q+:LinkDataWidth];
        push_beat.beat.keep = '1;
        push_beat.beat.last = header_last;
        push_beat.cmd_first = cmd_first_beat;
        push_beat.cmd_last = header_last;
      end
      TxData: begin
        push_valid = dout_beat_valid_i;
        push_beat.beat.data = dout_beat_i.data;
        push_beat.beat.keep = dout_beat_i.last ? keep_last_q : '1;
        push_beat.beat.last = dout_beat_i.last;
      end
      default: ;
    endcase
  end

  assign push_fire = push_valid && push_ready;
  // The abort check can only hold back the first header beat, never a last one, so
  // the packet end is decoded without it to keep the tag lookup off the next pick.
  assign packet_end = push_ready && (((state_q == TxHeader) && header_last)
                                     || ((state_q == TxData) && dout_beat_valid_i
                                         && dout_beat_i.last));
  assign dout_beat_ready_o = (state_q == TxData) && push_ready;

  // LINK OUTPUT REGISTER
  logic     out_valid;
  tx_beat_t out_beat;

  mo_skid #(
      .data_t(tx_beat_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .out_valid_o(out_valid),
      .out_ready_i(link_tx_ready_i),
      .out_data_o (out_beat)
  );

  assign link_tx_data_o = out_beat.beat.data;
  assign link_tx_keep_o = out_beat.beat.keep;
  assign link_tx_last_o = out_beat.beat.last;
  assign link_tx_valid_o = out_valid;

  // COMMAND EVENTS
  assign link_cmd_done = out_valid && link_tx_ready_i && out_beat.cmd_last;
  assign cmd_sent_valid_o = out_valid && link_tx_ready_i && out_beat.cmd_first;
  assign cmd_sent_tag_o = out_beat.tag;
  assign cmd_done_valid_o = link_cmd_done || drop;
  assign cmd_done_tag_o = link_cmd_done ? out_beat.tag : cur_tag_q;
  assign cmd_done_dropped_o = drop;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [DoutSegWidth-1:0] dout_beats_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_beats_left_q <= '0;
    end else if (pick_dout) begin
      dout_beats_left_q <= DoutSegWidth'((dout_seg_i.length + 32'd7) >> 3);
    end else if (state_q == TxData && push_fire) begin
      dout_beats_left_q <= dout_beats_left_q - 1'b1;
    end
  end

  ctx_rsp_paired_a :
  assert property (ctx_rsp_valid_i |-> pend_valid && ctx_in_ready);
  ctx_outstanding_a :
  assert property (pend_count + ctx_count <= CtxCountWidth'(CtxDepth));
  pend_room_a :
  assert property (ctx_rd_valid_o && ctx_rd_ready_i |-> pend_in_ready);
  dout_seg_length_a :
  assert property (dout_seg_valid_i |-> dout_seg_i.length != '0);
  dout_last_count_a :
  assert property (state_q == TxData && dout_beat_valid_i |->
                   dout_beat_i.last == (dout_beats_left_q == DoutSegWidth'(1)));
  dout_seg_stable_a :
  assert property (dout_seg_valid_i && !dout_seg_ready_o |=> dout_seg_valid_i && $stable(
      dout_seg_i
  ));
  dout_beat_stable_a :
  assert property (dout_beat_valid_i && !dout_beat_ready_o |=> dout_beat_valid_i && $stable(
      dout_beat_i
  ));
  link_stable_a :
  assert property (link_tx_valid_o && !link_tx_ready_i |=> link_tx_valid_o && $stable(
      {link_tx_data_o, link_tx_keep_o, link_tx_last_o}
  ));
  one_pick_a :
  assert property (!(pick_cmd && pick_dout));
  header_loaded_a :
  assert property (pick_cmd || pick_dout |-> hdr_load);
  packet_end_a :
  assert property (packet_end == (push_fire && push_beat.beat.last));
  drop_only_first_a :
  assert property (drop |-> cmd_first_beat && !push_fire);
`endif

endmodule
