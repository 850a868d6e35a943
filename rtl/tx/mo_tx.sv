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
    input  logic                      tm_req_valid_i,
    output logic                      tm_req_ready_o,
    input  tm_req_t                   tm_req_i,
    input  logic                      cmd_hold_i,
    input  logic    [Cfg.NumTags-1:0] cmd_drop_i,
    input  logic    [Cfg.NumTags-1:0] answered_i,
    output logic                      cmd_sent_valid_o,
    output tag_t                      cmd_sent_tag_o,
    output logic                      cmd_done_valid_o,
    output tag_t                      cmd_done_tag_o,
    output logic                      cmd_done_dropped_o,

    // Query write data, read by the RTT engine
    output logic   qry_grant_valid_o,
    input  logic   qry_grant_ready_i,
    output grant_t qry_grant_o,
    output logic   [QryOpenSlots-1:0] qry_open_o,
    output tag_t   [QryOpenSlots-1:0] qry_open_tag_o,

    // Local answer of a Query write whose data read failed before it was sent
    output logic    answer_valid_o,
    input  logic    answer_ready_i,
    output answer_t answer_o,

    // Link transmit stream
    output logic [LinkDataWidth-1:0] link_tx_data_o,
    output logic [LinkKeepWidth-1:0] link_tx_keep_o,
    output logic                     link_tx_last_o,
    output logic                     link_tx_valid_o,
    input  logic                     link_tx_ready_i,

    // Link layer running, registered at the top
    input logic run_i
);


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

  typedef enum logic [2:0] {
    TxIdle,
    TxHeader,
    TxData,
    TxSink,  // beats of a dropped Query write, taken and not sent
    TxEnd  // dropped or failed Query write, waiting to report
  } tx_state_e;

  typedef enum logic [1:0] {
    PacketCommand,
    PacketDataOut,
    PacketTaskMgmt,
    PacketQuery
  } packet_e;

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
  logic                           ctx_pop;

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

  // A command stays at the head of this FIFO until its first beat goes out or it is
  // dropped, so a hold or an abort that comes while it waits still stops it.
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
      .out_ready_i(ctx_pop),
      .out_data_o (ctx_head),
      .count_o    (ctx_count)
  );

  // HEAD COMMAND CHECK
  // The drop lookup is registered to keep the tag decode off the pick. The head is
  // only sent or dropped once its lookup has been taken in an earlier cycle.
  // A picked command leaves the FIFO one cycle after its pick, because the pick
  // waits for link ready and the wide FIFO load must not.
  logic head_fresh_q;
  logic head_drop_q;
  logic head_drop;
  logic head_query_write;
  logic park_take;
  logic park_valid_q;
  logic hold_q;
  logic cmd_ok;
  logic link_cmd_done;
  logic pick_cmd;
  logic pick_cmd_q;
  logic main_valid_q;
  tx_beat_t main_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q <= 1'b0;
      head_drop_q  <= 1'b0;
      pick_cmd_q   <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      hold_q       <= cmd_hold_i;
      head_fresh_q <= ctx_valid && !ctx_pop && !pick_cmd;
      head_drop_q  <= cmd_drop_i[ctx_head.tag[TagIdxWidth-1:0]];
      pick_cmd_q   <= pick_cmd;
    end
  end

  // A dropped command and a finished one would share cmd_done, so the drop waits while
  // the last beat of a command is on the link. Testing the beat rather than its
  // handshake keeps link ready off the FIFO.
  assign head_drop = ctx_valid && head_fresh_q && head_drop_q && !(main_valid_q && main_q.cmd_last);
  assign head_query_write = (ctx_head.ctx.kind == DescQuery) && (ctx_head.ctx.dir == DirWrite);
  // The turns use the hold of the last cycle and only the picks see the live one,
  // so the late hold stays off the header and beat muxes. A rising hold costs one
  // idle cycle.
  assign cmd_ok = ctx_valid && head_fresh_q && !head_drop_q && !hold_q && !head_query_write;

  // A Query write leaves the FIFO for the park, so the commands behind it can
  // go while its data is read.
  assign park_take = ctx_valid && head_fresh_q && !head_drop_q && head_query_write && !park_valid_q;

  // HEADER BUILDERS
  upiu_hdr_t cmd_hdr;
  upiu_hdr_t dout_hdr;
  upiu_hdr_t tm_hdr;
  logic      tm_names_tag;

  always_comb begin
    cmd_hdr = '0;
    cmd_hdr.task_tag = ctx_head.tag;
    case (ctx_head.ctx.kind)
      // A Query read has direction none, because direction read fails the descriptor checks.
      DescQuery: begin
        cmd_hdr.upiu_type = UpiuQueryReq;
        cmd_hdr.flags[FlagRead] = (ctx_head.ctx.dir != DirWrite);
        cmd_hdr.flags[FlagWrite] = (ctx_head.ctx.dir == DirWrite);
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

  assign tm_names_tag = (tm_req_i.func == TmAbortTask) || (tm_req_i.func == TmQueryTask);

  always_comb begin
    tm_hdr = '0;
    tm_hdr.upiu_type = UpiuTmReq;
    tm_hdr.lun = tm_req_i.lun;
    tm_hdr.task_tag = tm_req_i.task_tag;
    tm_hdr.func = tm_req_i.func;
    tm_hdr.word2[7:0] = tm_req_i.lun;
    if (tm_names_tag) begin
      tm_hdr.word3[7:0] = tm_req_i.target_tag;
    end
  end

  // QUERY WRITE PARK
  // The parked header waits for its data segment, which comes back from the RTT
  // engine through the Data Out path and is sent as the Query Request.
  upiu_hdr_t park_hdr_q;
  logic      park_release;
  logic      qry_grant_valid_q;
  grant_t    qry_grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q      <= 1'b0;
      qry_grant_valid_q <= 1'b0;
    end else begin
      if (park_take) begin
        park_valid_q <= 1'b1;
      end else if (park_release) begin
        park_valid_q <= 1'b0;
      end
      if (park_take) begin
        qry_grant_valid_q <= 1'b1;
      end else if (qry_grant_ready_i) begin
        qry_grant_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_take) begin
      park_hdr_q         <= cmd_hdr;
      park_hdr_q.seg_len <= ctx_head.ctx.exp_len;
      qry_grant_q.tag    <= ctx_head.tag;
      qry_grant_q.lun    <= '0;
      qry_grant_q.offset <= '0;
      qry_grant_q.count  <= ctx_head.ctx.exp_len;
    end
  end

  assign qry_grant_valid_o = qry_grant_valid_q;
  assign qry_grant_o = qry_grant_q;

  // OPEN QUERY WRITES
  // A Query write's tag stays open from its park to its command done event, so
  // the DMA keeps it busy while an early answer can still meet reads of its
  // data. One Query can stream while the next is parked, so two slots suffice.
  logic [QryOpenSlots-1:0] qry_open_q;
  tag_t [QryOpenSlots-1:0] qry_open_tag_q;
  logic                    qry_open_pick;  // slot that takes the next park

  assign qry_open_pick = qry_open_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qry_open_q <= '0;
    end else begin
      for (int unsigned i = 0; i < QryOpenSlots; i++) begin
        if (park_take && qry_open_pick == 1'(i)) begin
          qry_open_q[i] <= 1'b1;
        end else if (cmd_done_valid_o && cmd_done_tag_o == qry_open_tag_q[i]) begin
          qry_open_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < QryOpenSlots; i++) begin
      if (park_take && qry_open_pick == 1'(i)) begin
        qry_open_tag_q[i] <= ctx_head.tag;
      end
    end
  end

  assign qry_open_o = qry_open_q;
  assign qry_open_tag_o = qry_open_tag_q;

  // QUERY RECORD CHECK
  // A Query write is a command until its first beat is offered, so its record
  // takes the same registered drop lookup as the head command.
  logic seg_fresh_q;
  logic seg_drop_q;
  logic seg_answered_q;
  logic seg_query;
  logic seg_quiet;
  logic seg_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_fresh_q <= 1'b0;
    end else begin
      seg_fresh_q <= dout_seg_valid_i && !dout_seg_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    seg_drop_q     <= cmd_drop_i[dout_seg_i.tag[TagIdxWidth-1:0]];
    seg_answered_q <= answered_i[dout_seg_i.tag[TagIdxWidth-1:0]];
  end

  assign seg_query = dout_seg_i.query;
  assign seg_quiet = dout_seg_i.discard || seg_drop_q;  // nothing goes on the link
  assign seg_go    = !seg_query || (seg_fresh_q && (seg_quiet || !hold_q));

  // PACKET ARBITER
  // Every packet pushes its first header beat in the cycle it is picked, straight
  // from its source. A command also needs the beat to land in the output register,
  // so that it is offered in the next cycle and counted as sent there.
  tx_state_e state_q;
  logic [BeatIdxWidth-1:0] beat_q;
  packet_e packet_q;
  logic last_dout_q;
  tag_t cur_tag_q;
  upiu_hdr_t hdr_q;
  logic [LinkKeepWidth-1:0] keep_last_q;
  logic idle;
  logic tm_turn;
  logic dout_turn;
  logic dout_waiting;  // Data Out would have the turn without task management
  logic cmd_turn;
  logic pick_tm;
  logic pick_dout;
  logic header_last;
  logic push_valid;
  logic push_ready;
  logic push_direct;
  logic push_fire;
  tx_beat_t push_beat;
  logic packet_end;
  upiu_hdr_t next_hdr;
  upiu_hdr_t dout_side_hdr;
  upiu_hdr_t cmd_or_dout_hdr;  // the header unless task management waits
  logic end_unsent_q;
  logic end_ready;
  logic qry_end;
  logic answer_valid_q;

  // Task management first, then Data Out and commands take turns when both wait.
  // A Query Request is offered in the cycle after its pick, as a command is.
  assign idle = (state_q == TxIdle);
  assign tm_turn = tm_req_valid_i;
  assign dout_waiting = dout_seg_valid_i && seg_go && (!cmd_ok || !last_dout_q);
  assign dout_turn = !tm_turn && dout_waiting;
  assign cmd_turn = !tm_turn && !dout_turn && cmd_ok;

  assign pick_tm = idle && tm_turn && push_ready;
  assign pick_dout = idle && dout_turn
                   && (!seg_query ? push_ready : (seg_quiet || (push_direct && !cmd_hold_i)));
  assign pick_cmd = idle && cmd_turn && push_direct && !cmd_hold_i;
  assign park_release = pick_dout && seg_query;

  assign tm_req_ready_o = pick_tm;
  assign dout_seg_ready_o = pick_dout;
  assign ctx_pop = pick_cmd_q || head_drop || park_take;

  assign header_last = (beat_q == LastHeaderBeat);
  // The turn inputs arrive late, so each makes one pick between headers formed
  // without it, and task management picks last.
  assign dout_side_hdr = seg_query ? park_hdr_q : dout_hdr;
  assign cmd_or_dout_hdr = dout_waiting ? dout_side_hdr : cmd_hdr;
  assign next_hdr = tm_turn ? tm_hdr : cmd_or_dout_hdr;

  // A dropped or failed Query write shares the command done event with the
  // link and the head drop, so it waits for both to be clear.
  assign end_ready        = !(main_valid_q && main_q.cmd_last) && !head_drop
                          && !(end_unsent_q && answer_valid_q);
  assign qry_end = (state_q == TxEnd) && end_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= TxIdle;
      beat_q      <= '0;
      packet_q    <= PacketCommand;
      last_dout_q <= 1'b0;
    end else if (pick_dout && seg_query && seg_quiet) begin
      state_q     <= dout_seg_i.discard ? TxEnd : TxSink;
      last_dout_q <= 1'b1;
    end else if (pick_tm || pick_dout || pick_cmd) begin
      state_q <= TxHeader;
      beat_q  <= BeatIdxWidth'(1);
      if (pick_tm) begin
        packet_q <= PacketTaskMgmt;
      end else if (pick_dout) begin
        packet_q <= seg_query ? PacketQuery : PacketDataOut;
      end else begin
        packet_q <= PacketCommand;
      end
      if (!pick_tm) begin
        last_dout_q <= pick_dout;
      end
    end else if (state_q == TxSink) begin
      if (dout_beat_valid_i && dout_beat_i.last) begin
        state_q <= TxEnd;
      end
    end else if (qry_end) begin
      state_q <= TxIdle;
    end else if (packet_end) begin
      state_q <= TxIdle;
    end else if ((state_q == TxHeader) && push_fire) begin
      beat_q <= beat_q + 1'b1;
      if (header_last) begin
        state_q <= TxData;
      end
    end
  end

  // The header registers load whatever source is on turn while idle, so the wide
  // load does not wait for the pick.
  always_ff @(posedge clk_i) begin
    if (idle) begin
      hdr_q        <= next_hdr;
      cur_tag_q    <= next_hdr.task_tag;
      keep_last_q  <= (dout_seg_i.length[2:0] == '0) ? '1 : ~(8'hff << dout_seg_i.length[2:0]);
      end_unsent_q <= dout_seg_i.read_failed && !seg_answered_q;
    end
  end

  // BEAT SELECT
  always_comb begin
    push_valid = 1'b0;
    push_beat = '0;
    push_beat.tag = cur_tag_q;
    push_beat.beat.keep = '1;
    case (state_q)
      TxIdle: begin
        push_valid = pick_tm || (pick_dout && !(seg_query && seg_quiet)) || pick_cmd;
        push_beat.beat.data = next_hdr[LinkDataWidth-1:0];
        push_beat.cmd_first = cmd_turn || (dout_turn && seg_query);
        push_beat.tag = dout_turn ? dout_seg_i.tag : ctx_head.tag;
      end
      TxHeader: begin
        push_valid = 1'b1;
        push_beat.beat.data = hdr_q[LinkDataWidth*beat_q+:LinkDataWidth];
        push_beat.beat.last = (packet_q != PacketDataOut) && (packet_q != PacketQuery)
                            && header_last;
        push_beat.cmd_last = (packet_q == PacketCommand) && header_last;
      end
      TxData: begin
        push_valid = dout_beat_valid_i;
        push_beat.beat.data = dout_beat_i.data;
        push_beat.beat.keep = dout_beat_i.last ? keep_last_q : '1;
        push_beat.beat.last = dout_beat_i.last;
        push_beat.cmd_last = (packet_q == PacketQuery) && dout_beat_i.last;
      end
      default: ;
    endcase
  end

  assign push_fire = push_valid && push_ready;
  assign packet_end = push_fire && push_beat.beat.last;
  assign dout_beat_ready_o = ((state_q == TxData) && push_ready) || (state_q == TxSink);

  // LINK OUTPUT REGISTER
  // A register with a skid entry behind it. Only beats pushed while the skid entry is
  // free and the register can load go straight to the link, which is what a
  // command's first beat waits for. A command is picked only while the register
  // is empty, so the link ready, which arrives late, does not reach the pick.
  logic     skid_valid_q;
  tx_beat_t skid_q;
  // The wide selects of the output register read their own copy of the skid
  // valid bit. Without the keep, synthesis joins the copies and the pushes and
  // picks wait behind the buffers of those selects.
  (* keep *)
  logic     skid_sel_q;
  logic     main_load;
  logic     offered_q;  // the beat in the output register was offered in the last cycle
  logic     link_valid_q;
  logic     link_fire;
  logic     drain_q;  // the rest of an ended packet leaves here and is not offered
  logic     drain_start;
  logic     drain_end;
  logic     drain_next;
  logic     open_q;  // a beat of the packet on the link has been taken, and its last not
  logic     main_valid_next;

  assign main_load   = !main_valid_q || drain_q || link_tx_ready_i;
  assign push_ready  = !skid_valid_q;
  assign push_direct = !skid_valid_q && !main_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_sel_q   <= 1'b0;
      offered_q    <= 1'b0;
    end else begin
      offered_q    <= link_valid_q && !link_tx_ready_i;
      main_valid_q <= main_valid_next;
      if (main_load) begin
        skid_valid_q <= 1'b0;
        skid_sel_q   <= 1'b0;
      end else if (push_fire) begin
        skid_valid_q <= 1'b1;
        skid_sel_q   <= 1'b1;
      end
    end
  end

  assign main_valid_next = main_load ? (skid_valid_q || push_fire) : main_valid_q;

  // LINK RUN
  // While the link layer is not running, a packet that it has begun to take is
  // ended here. Its remaining beats pass through the output register without
  // being offered, so every event they carry still fires, and the drain stops
  // after its last beat. A packet that the link has not begun stays offered.
  assign link_fire = link_valid_q && link_tx_ready_i;
  assign drain_start = !run_i && open_q;
  assign drain_end = drain_q && main_valid_q && main_q.beat.last;
  assign drain_next = drain_start || (drain_q && !drain_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      drain_q      <= 1'b0;
      link_valid_q <= 1'b0;
    end else begin
      if (drain_start) begin
        open_q <= 1'b0;
      end else if (link_fire) begin
        open_q <= !main_q.beat.last;
      end
      drain_q      <= drain_next;
      link_valid_q <= main_valid_next && !drain_next;
    end
  end

  // The skid entry takes every beat pushed at it while it is free, so its load does
  // not wait for link ready. It is only read once its valid bit is set.
  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_q <= skid_sel_q ? skid_q : push_beat;
    end
    if (!skid_sel_q) begin
      skid_q <= push_beat;
    end
  end

  assign link_tx_data_o = main_q.beat.data;
  assign link_tx_keep_o = main_q.beat.keep;
  assign link_tx_last_o = main_q.beat.last;
  assign link_tx_valid_o = link_valid_q;

  // COMMAND EVENTS
  // A command is sent from the first cycle its first beat is offered, accepted or not.
  // Its last beat is done when the link takes it or the drain passes it. The tag
  // select reads only registers, because the other done sources wait while the
  // last beat of a command sits in the output register.
  assign link_cmd_done = main_valid_q && main_q.cmd_last && (link_tx_ready_i || drain_q);
  assign cmd_sent_valid_o = link_valid_q && main_q.cmd_first && !offered_q;
  assign cmd_sent_tag_o = main_q.tag;
  assign cmd_done_valid_o = link_cmd_done || head_drop || qry_end;
  assign cmd_done_tag_o = (main_valid_q && main_q.cmd_last) ? main_q.tag
                        : head_drop ? ctx_head.tag : cur_tag_q;
  assign cmd_done_dropped_o = head_drop || (qry_end && !end_unsent_q);

  // LOCAL ANSWER
  // Answers from the receive parser have the channel first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else if (qry_end && end_unsent_q) begin
      answer_valid_q <= 1'b1;
    end else if (answer_ready_i) begin
      answer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qry_end && end_unsent_q) begin
      answer_o.tag <= cur_tag_q;
    end
  end

  assign answer_o.upiu_type = UpiuQueryResp;
  assign answer_o.status = ScsiGood;
  assign answer_o.response = RespNotSent;
  assign answer_o.flags = '0;
  assign answer_o.residual = '0;
  assign answer_valid_o = answer_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  qry_open_room_a :
  assert property (park_take |-> !(&qry_open_q));

  logic [DoutSegWidth-1:0] dout_beats_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_beats_left_q <= '0;
    end else if (pick_dout) begin
      dout_beats_left_q <= DoutSegWidth'((dout_seg_i.length + 32'd7) >> 3);
    end else if ((state_q == TxData && push_fire) || (state_q == TxSink && dout_beat_valid_i)) begin
      dout_beats_left_q <= dout_beats_left_q - 1'b1;
    end
  end

  // Context reads
  ctx_rsp_paired_a :
  assert property (ctx_rsp_valid_i |-> pend_valid && ctx_in_ready);
  ctx_outstanding_a :
  assert property (pend_count + ctx_count <= CtxCountWidth'(CtxDepth));
  pend_room_a :
  assert property (ctx_rd_valid_o && ctx_rd_ready_i |-> pend_in_ready);

  // Handshakes
  dout_seg_length_a :
  assert property (dout_seg_valid_i |-> dout_seg_i.length != '0);
  dout_last_count_a :
  assert property ((state_q == TxData || state_q == TxSink) && dout_beat_valid_i |->
                   dout_beat_i.last == (dout_beats_left_q == DoutSegWidth'(1)));
  dout_seg_stable_a :
  assert property (dout_seg_valid_i && !dout_seg_ready_o |=> dout_seg_valid_i && $stable(
      dout_seg_i
  ));
  dout_beat_stable_a :
  assert property (dout_beat_valid_i && !dout_beat_ready_o |=> dout_beat_valid_i && $stable(
      dout_beat_i
  ));
  tm_req_stable_a :
  assert property (tm_req_valid_i && !tm_req_ready_o |=> tm_req_valid_i && $stable(tm_req_i));
  // An open packet may be withdrawn while the link layer is not running.
  link_stable_a :
  assert property (link_tx_valid_o && !link_tx_ready_i && !(!run_i && open_q) |=> link_tx_valid_o
                   && $stable(
      {link_tx_data_o, link_tx_keep_o, link_tx_last_o}
  ));

  // Arbiter
  one_pick_a :
  assert property ($onehot0({pick_tm, pick_dout, pick_cmd}));
  tm_first_a :
  assert property (idle && tm_req_valid_i && push_ready |-> pick_tm);
  hold_stops_command_a :
  assert property (cmd_hold_i |-> !pick_cmd);
  hold_stops_query_a :
  assert property (cmd_hold_i && seg_query && !seg_quiet |-> !pick_dout);
  query_parked_a :
  assert property (dout_seg_valid_i && seg_query |-> park_valid_q
                   && dout_seg_i.tag == park_hdr_q.task_tag);
  discard_is_query_a :
  assert property (dout_seg_valid_i && dout_seg_i.discard |-> seg_query);
  one_done_source_a :
  assert property ($onehot0({link_cmd_done, head_drop, qry_end}));
  park_take_alone_a :
  assert property (!(park_take && (pick_cmd_q || head_drop)));
  query_grant_stable_a :
  assert property (qry_grant_valid_o && !qry_grant_ready_i |=> qry_grant_valid_o && $stable(
      qry_grant_o
  ));
  answer_stable_a :
  assert property (answer_valid_o && !answer_ready_i |=> answer_valid_o && $stable(answer_o));
  query_offered_next_a :
  assert property (pick_dout && seg_query && !seg_quiet |=> link_tx_valid_o
                   && main_q.cmd_first && cmd_sent_valid_o);
  one_done_a :
  assert property (!(link_cmd_done && head_drop));
  no_drop_and_pick_a :
  assert property (!(pick_cmd_q && head_drop));
  picked_head_waits_a :
  assert property (pick_cmd |=> ctx_valid && $stable(ctx_head));
  skid_only_when_full_a :
  assert property (skid_valid_q |-> main_valid_q);
  skid_copy_a :
  assert property (skid_sel_q == skid_valid_q);

  // A command's first beat is offered in the cycle after its pick, and reported then.
  command_offered_next_a :
  assert property (pick_cmd |=> link_tx_valid_o && main_q.cmd_first && cmd_sent_valid_o &&
                   cmd_sent_tag_o == $past(
      ctx_head.tag
  ));
  command_first_direct_a :
  assert property (skid_valid_q |-> !skid_q.cmd_first);
  sent_once_a :
  assert property (cmd_sent_valid_o && !link_tx_ready_i |=> !cmd_sent_valid_o);
  sent_offered_a :
  assert property (cmd_sent_valid_o |-> link_tx_valid_o);

  // Link run
  logic left_mid_q;  // a beat of the packet in the output register has left it

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_mid_q <= 1'b0;
    end else if (main_valid_q && (link_tx_ready_i || drain_q)) begin
      left_mid_q <= !main_q.beat.last;
    end
  end

  valid_not_drained_a :
  assert property (link_tx_valid_o == (main_valid_q && !drain_q));
  running_no_drain_a :
  assert property (run_i && !drain_q |=> !drain_q);
  drain_whole_packet_a :
  assert property (drain_q |-> !link_tx_valid_o && left_mid_q);
  offer_continues_a :
  assert property (link_tx_valid_o |-> left_mid_q == open_q);
  drain_done_a :
  assert property (drain_q && main_valid_q && main_q.cmd_last |-> cmd_done_valid_o
                   && cmd_done_tag_o == main_q.tag);
`endif

endmodule
