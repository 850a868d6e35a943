// Unit testbench of the link run rules at the transmit builder and the receive parser.
module tb_run;

  import mo_pkg::*;

  localparam mo_cfg_t Cfg = MoSmallCfg;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int TimeoutCycles = 20000;

  // CLOCK AND RESET
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  int    errors = 0;
  string test_name;
  int    seed;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // LINK LAYER
  // The link layer is reset alone for some cycles. Its run output is low from
  // the reset until the first clock edge at which the reset is released, and it
  // takes and offers beats again from that edge on. The engine's top registers
  // the run output once, and the units see the registered copy.
  logic link_up = 1'b1;
  logic link_run = 1'b1;
  logic run_q;
  int   link_resets = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= link_run;
    end
  end

  task automatic link_reset(int reset_cycles);
    link_up = 1'b0;
    link_run = 1'b0;
    link_resets++;
    wait_cycles(reset_cycles + 1);
    link_up  = 1'b1;
    link_run = 1'b1;
  endtask

  // TRANSMIT BUILDER PORTS
  logic                              cmd_go_valid;
  logic                              cmd_go_ready;
  tag_t                              cmd_go_tag;
  logic                              ctx_rd_valid;
  tag_t                              ctx_rd_tag;
  logic                              ctx_rsp_valid;
  ctx_t                              ctx_rsp;
  logic                              dout_seg_valid;
  logic                              dout_seg_ready;
  dout_seg_t                         dout_seg;
  logic                              dout_beat_valid;
  logic                              dout_beat_ready;
  dout_beat_t                        dout_beat;
  logic                              tm_req_valid;
  logic                              tm_req_ready;
  tm_req_t                           tm_req;
  logic                              cmd_sent_valid;
  tag_t                              cmd_sent_tag;
  logic                              cmd_done_valid;
  tag_t                              cmd_done_tag;
  logic                              cmd_done_dropped;
  logic                              qry_grant_valid;
  grant_t                            qry_grant;
  logic       [    QryOpenSlots-1:0] qry_open;
  tag_t       [    QryOpenSlots-1:0] qry_open_tag;
  logic                              tx_answer_valid;
  answer_t                           tx_answer;
  logic       [   LinkDataWidth-1:0] tx_data;
  logic       [   LinkKeepWidth-1:0] tx_keep;
  logic                              tx_last;
  logic                              tx_valid;
  logic                              tx_ready;

  mo_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmd_go_valid_i    (cmd_go_valid),
      .cmd_go_ready_o    (cmd_go_ready),
      .cmd_go_tag_i      (cmd_go_tag),
      .ctx_rd_valid_o    (ctx_rd_valid),
      .ctx_rd_ready_i    (1'b1),
      .ctx_rd_tag_o      (ctx_rd_tag),
      .ctx_rsp_valid_i   (ctx_rsp_valid),
      .ctx_rsp_i         (ctx_rsp),
      .dout_seg_valid_i  (dout_seg_valid),
      .dout_seg_ready_o  (dout_seg_ready),
      .dout_seg_i        (dout_seg),
      .dout_beat_valid_i (dout_beat_valid),
      .dout_beat_ready_o (dout_beat_ready),
      .dout_beat_i       (dout_beat),
      .tm_req_valid_i    (tm_req_valid),
      .tm_req_ready_o    (tm_req_ready),
      .tm_req_i          (tm_req),
      .cmd_hold_i        (1'b0),
      .cmd_drop_i        ('0),
      .answered_i        ('0),
      .cmd_sent_valid_o  (cmd_sent_valid),
      .cmd_sent_tag_o    (cmd_sent_tag),
      .cmd_done_valid_o  (cmd_done_valid),
      .cmd_done_tag_o    (cmd_done_tag),
      .cmd_done_dropped_o(cmd_done_dropped),
      .qry_grant_valid_o (qry_grant_valid),
      .qry_grant_ready_i (1'b1),
      .qry_grant_o       (qry_grant),
      .qry_open_o        (qry_open),
      .qry_open_tag_o    (qry_open_tag),
      .answer_valid_o    (tx_answer_valid),
      .answer_ready_i    (1'b1),
      .answer_o          (tx_answer),
      .link_tx_data_o    (tx_data),
      .link_tx_keep_o    (tx_keep),
      .link_tx_last_o    (tx_last),
      .link_tx_valid_o   (tx_valid),
      .link_tx_ready_i   (tx_ready),
      .run_i             (run_q)
  );

  // CONTEXT SRAM
  // Responses follow a read two cycles later, as in the tag allocator.
  ctx_t       ctx_mem    [NumTags];
  logic [1:0] ctx_pipe_q;
  tag_t       ctx_tag_q  [      2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pipe_q <= '0;
    end else begin
      ctx_pipe_q <= {ctx_pipe_q[0], ctx_rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    ctx_tag_q[0] <= ctx_rd_tag;
    ctx_tag_q[1] <= ctx_tag_q[0];
  end

  assign ctx_rsp_valid = ctx_pipe_q[1];
  assign ctx_rsp = ctx_mem[int'(ctx_tag_q[1])%NumTags];

  // DATA OUT SOURCE
  // A segment is offered with its beats behind it, each held until taken. The
  // local grant of a Query write comes back as one Query record.
  dout_seg_t  seg_queue      [$];
  dout_beat_t beat_queue     [$];
  int         dout_expected = 0;
  int         dout_taken = 0;

  function automatic logic [63:0] pattern(tag_t tag, len_t offset);
    return {8'hd0, tag, 16'h5a5a, offset};
  endfunction

  always @(negedge clk) begin
    dout_seg_valid  <= rst_n && seg_queue.size() != 0;
    dout_beat_valid <= rst_n && beat_queue.size() != 0;
    if (seg_queue.size() != 0) dout_seg <= seg_queue[0];
    if (beat_queue.size() != 0) dout_beat <= beat_queue[0];
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dout_seg_valid && dout_seg_ready) begin
        dout_seg_t seg;
        int beats;
        seg   = seg_queue.pop_front();
        beats = (int'(seg.length) + 7) / 8;
        for (int k = 0; k < beats; k++) begin
          beat_queue.push_back('{data: pattern(seg.tag, seg.offset + len_t'(8 * k)), last: k == beats - 1});
        end
      end
      if (dout_beat_valid && dout_beat_ready) begin
        void'(beat_queue.pop_front());
        dout_taken++;
      end
      if (qry_grant_valid) begin
        seg_queue.push_back('{tag: qry_grant.tag, lun: '0, offset: '0, length: qry_grant.count,
                              query: 1'b1, discard: 1'b0, read_failed: 1'b0});
        dout_expected += (int'(qry_grant.count) + 7) / 8;
      end
    end
  end

  task automatic data_out(tag_t tag, len_t offset, len_t length);
    seg_queue.push_back('{tag: tag, lun: 8'h02, offset: offset, length: length, query: 1'b0,
                          discard: 1'b0, read_failed: 1'b0});
    dout_expected += (int'(length) + 7) / 8;
  endtask

  // COMMAND AND TASK MANAGEMENT DRIVERS
  task automatic command(tag_t tag, desc_kind_e kind, dir_e dir, len_t exp_len);
    ctx_mem[int'(tag)%NumTags] = '{
        kind: kind,
        dir: dir,
        lun: 8'h03,
        exp_len: exp_len,
        query_func: 8'h01,
        opaque: {16{tag}}
    };
    cmd_go_valid = 1'b1;
    cmd_go_tag   = tag;
    do @(posedge clk); while (!cmd_go_ready);
    @(negedge clk);
    cmd_go_valid = 1'b0;
  endtask

  task automatic task_request(tm_req_t request);
    tm_req_valid = 1'b1;
    tm_req       = request;
    do @(posedge clk); while (!tm_req_ready);
    @(negedge clk);
    tm_req_valid = 1'b0;
  endtask

  // LINK SINK
  // The sink takes at most take_budget beats (no limit while negative), with
  // random stalls. Every beat taken is parsed into packets. A packet that a
  // link reset leaves open is recorded as ended, and the next beat taken must
  // start a packet of its own.
  typedef struct packed {
    logic [5:0]  upiu_type;
    tag_t        tag;
    logic [7:0]  func;
    len_t        seg_len;
    len_t        offset;
    logic [31:0] beats;
    logic        data_ok;
    logic        ended;
  } tx_pkt_t;

  int      take_budget = -1;
  int      stall_pct = 0;
  logic    sink_ready;
  tx_pkt_t tx_pkts                                [$];
  tx_pkt_t cur_pkt;
  int      sent_count                             [NumTags];
  int      done_count                             [NumTags];
  logic    held_q;
  logic    [LinkDataWidth+LinkKeepWidth:0] held_beat_q;
  int      tm_taken = 0;

  assign tx_ready = link_up && sink_ready && take_budget != 0;

  always @(negedge clk) sink_ready <= $urandom_range(99) >= stall_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_pkt = '0;
      held_q <= 1'b0;
    end else begin
      // A beat offered to a running link and not taken stays offered, unchanged.
      if (held_q && !(tx_valid && {tx_data, tx_keep, tx_last} == held_beat_q)) begin
        fail("beat withdrawn or changed before the running link took it");
      end
      held_q      <= tx_valid && !tx_ready && link_up;
      held_beat_q <= {tx_data, tx_keep, tx_last};

      if (!link_up && cur_pkt.beats != 0) begin
        cur_pkt.ended = 1'b1;
        tx_pkts.push_back(cur_pkt);
        cur_pkt = '0;
      end

      if (tx_valid && tx_ready) begin
        if (take_budget > 0) take_budget--;
        case (cur_pkt.beats)
          0: begin
            cur_pkt.upiu_type = tx_data[5:0];
            cur_pkt.tag = tx_data[31:24];
            cur_pkt.func = tx_data[39:32];
            cur_pkt.data_ok = 1'b1;
          end
          1: cur_pkt.seg_len = tx_data[31:0];
          2: cur_pkt.offset = tx_data[31:0];
          3: ;
          default: begin
            len_t byte_offset;
            byte_offset = (cur_pkt.upiu_type == UpiuQueryReq ? '0 : cur_pkt.offset)
                        + 8 * (cur_pkt.beats - 4);
            if (tx_data != pattern(cur_pkt.tag, byte_offset)) cur_pkt.data_ok = 1'b0;
          end
        endcase
        cur_pkt.beats++;
        if (tx_last) begin
          tx_pkts.push_back(cur_pkt);
          cur_pkt = '0;
        end
      end

      if (tm_req_valid && tm_req_ready) tm_taken++;
      if (cmd_sent_valid) sent_count[int'(cmd_sent_tag)%NumTags]++;
      if (cmd_done_valid) begin
        done_count[int'(cmd_done_tag)%NumTags]++;
        if (cmd_done_dropped) fail($sformatf("command of tag %0d reported as dropped", cmd_done_tag));
      end
      if (tx_answer_valid) fail($sformatf("local answer for tag %0d", tx_answer.tag));
    end
  end

  // Packet beats from the header encoding: 4 header beats and one per 8 data bytes
  function automatic int packet_beats(len_t seg_len);
    return 4 + (int'(seg_len) + 7) / 8;
  endfunction

  function automatic void expect_packet(logic [5:0] upiu_type, tag_t tag, len_t seg_len,
                                        len_t offset, bit ended);
    tx_pkt_t p;
    if (tx_pkts.size() == 0) begin
      fail($sformatf("no packet of type 0x%02h tag %0d on the link", upiu_type, tag));
      return;
    end
    p = tx_pkts.pop_front();
    if (p.upiu_type != upiu_type || p.tag != tag) begin
      fail($sformatf("packet of type 0x%02h tag %0d where type 0x%02h tag %0d was due",
                     p.upiu_type, p.tag, upiu_type, tag));
    end
    if (p.ended != ended) begin
      fail($sformatf("packet of type 0x%02h tag %0d %s", upiu_type, tag,
                     ended ? "not ended by the link reset" : "ended"));
    end
    if (!ended && p.beats != 32'(packet_beats(seg_len))) begin
      fail($sformatf("packet of type 0x%02h tag %0d has %0d beats, not %0d", upiu_type, tag,
                     p.beats, packet_beats(seg_len)));
    end
    if (ended && (p.beats == 0 || p.beats >= 32'(packet_beats(seg_len)))) begin
      fail($sformatf("ended packet of type 0x%02h tag %0d has %0d beats", upiu_type, tag, p.beats));
    end
    if (p.beats > 1 && p.seg_len != seg_len) begin
      fail($sformatf("packet of tag %0d declares %0d bytes, not %0d", tag, p.seg_len, seg_len));
    end
    if (p.beats > 2 && upiu_type == UpiuDataOut && p.offset != offset) begin
      fail($sformatf("Data Out of tag %0d at offset %0d, not %0d", tag, p.offset, offset));
    end
    if (!p.data_ok) fail($sformatf("wrong data in the packet of tag %0d", tag));
  endfunction

  function automatic void expect_command_events(tag_t tag, int sent, int done);
    if (sent_count[int'(tag)%NumTags] != sent || done_count[int'(tag)%NumTags] != done) begin
      fail($sformatf("tag %0d: %0d sent and %0d done events, not %0d and %0d", tag,
                     sent_count[int'(tag)%NumTags], done_count[int'(tag)%NumTags], sent, done));
    end
  endfunction

  task automatic wait_taken(int beats);
    int start;
    start = cycle;
    while (cur_pkt.beats < beats && cycle - start < 1000) @(negedge clk);
    if (cur_pkt.beats < beats) fail($sformatf("only %0d beats taken", cur_pkt.beats));
  endtask

  task automatic wait_tx_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(negedge clk);
      quiet = (tx_valid || seg_queue.size() != 0 || beat_queue.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  // RECEIVE PARSER PORTS
  glb_cfg_t                     glb_cfg;
  logic     [LinkDataWidth-1:0] rx_data;
  logic     [LinkKeepWidth-1:0] rx_keep;
  logic                         rx_last;
  logic                         rx_valid;
  logic                         rx_ready;
  logic                         alloc_valid;
  logic                         alloc_ready;
  alloc_t                       alloc;
  logic     [      NumTags-1:0] live;
  logic     [      NumTags-1:0] answered;
  logic                         grant_valid;
  grant_t                       grant;
  logic     [      NumTags-1:0] grant_held;
  logic                         din_hdr_valid;
  logic                         din_hdr_ready;
  din_hdr_t                     din_hdr;
  logic                         din_beat_valid;
  logic                         din_beat_ready;
  link_beat_t                   din_beat;
  logic                         answer_valid;
  answer_t                      answer;
  logic                         tm_resp_valid;
  tm_resp_t                     tm_resp;
  logic                         tag_err_valid;
  tag_err_t                     tag_err;
  logic                         rx_late;
  logic                         err_valid;
  err_ev_t                      err_ev;

  mo_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .glb_cfg_i         (glb_cfg),
      .link_rx_data_i    (rx_data),
      .link_rx_keep_i    (rx_keep),
      .link_rx_last_i    (rx_last),
      .link_rx_valid_i   (rx_valid),
      .link_rx_ready_o   (rx_ready),
      .run_i             (run_q),
      .alloc_valid_i     (alloc_valid && alloc_ready),
      .alloc_ready_o     (alloc_ready),
      .alloc_i           (alloc),
      .live_i            (live),
      .answered_i        (answered),
      .rtt_block_i       ('0),
      .grant_valid_o     (grant_valid),
      .grant_ready_i     (1'b1),
      .grant_o           (grant),
      .grant_done_valid_i(1'b0),
      .grant_done_tag_i  ('0),
      .grant_held_o      (grant_held),
      .din_hdr_valid_o   (din_hdr_valid),
      .din_hdr_ready_i   (din_hdr_ready),
      .din_hdr_o         (din_hdr),
      .din_beat_valid_o  (din_beat_valid),
      .din_beat_ready_i  (din_beat_ready),
      .din_beat_o        (din_beat),
      .answer_valid_o    (answer_valid),
      .answer_o          (answer),
      .tm_resp_valid_o   (tm_resp_valid),
      .tm_resp_o         (tm_resp),
      .tag_err_valid_o   (tag_err_valid),
      .tag_err_o         (tag_err),
      .late_o            (rx_late),
      .err_valid_o       (err_valid),
      .err_o             (err_ev)
  );

  // DMA AND RECOVERY MODELS
  // The DMA takes hand-overs with random stalls, or none while dma_stop is set.
  // Recovery makes a tag live at its allocation and answered at its answer event.
  din_hdr_t   hdr_log  [$];
  link_beat_t beat_log [$];
  answer_t    ans_log  [$];
  err_ev_t    err_log  [$];
  int         dma_stall_pct = 0;
  logic       dma_stop = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live     <= '0;
      answered <= '0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        live[int'(alloc.tag)%NumTags]     <= 1'b1;
        answered[int'(alloc.tag)%NumTags] <= 1'b0;
      end
      if (answer_valid) answered[int'(answer.tag)%NumTags] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    din_hdr_ready  <= !dma_stop && $urandom_range(99) >= dma_stall_pct;
    din_beat_ready <= !dma_stop && $urandom_range(99) >= dma_stall_pct;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (din_hdr_valid && din_hdr_ready) hdr_log.push_back(din_hdr);
      if (din_beat_valid && din_beat_ready) beat_log.push_back(din_beat);
      if (answer_valid) ans_log.push_back(answer);
      if (err_valid) err_log.push_back(err_ev);
      if (tm_resp_valid) fail("task management answer");
      if (rx_late) fail("late traffic");
      if (grant_valid) fail($sformatf("grant for tag %0d", grant.tag));
    end
  end

  task automatic allocate(tag_t tag, desc_kind_e kind, dir_e dir, len_t exp_len);
    alloc = '0;
    alloc.tag = tag;
    alloc.kind = kind;
    alloc.dir = dir;
    alloc.exp_len = exp_len;
    alloc_valid = 1'b1;
    do @(posedge clk); while (!alloc_ready);
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // LINK SOURCE
  logic [63:0] pkt_words[$];

  function automatic logic [63:0] din_word(tag_t tag, int index);
    return {8'hd1, tag, 16'(index), 32'hc0de_0000 + 32'(index)};
  endfunction

  // Header beats of a device UPIU from the header encoding, then its data beats
  function automatic void build_packet(logic [5:0] upiu_type, tag_t tag, len_t seg_len,
                                       len_t offset, logic [7:0] status);
    upiu_hdr_t hdr;
    hdr = '0;
    hdr.upiu_type = upiu_type_e'(upiu_type);
    hdr.task_tag = tag;
    hdr.status = status;
    hdr.seg_len = seg_len;
    hdr.word2 = offset;
    pkt_words.delete();
    for (int k = 0; k < 4; k++) pkt_words.push_back(hdr[64*k+:64]);
    for (int k = 0; k < (int'(seg_len) + 7) / 8; k++) pkt_words.push_back(din_word(tag, k));
  endfunction

  // Sends the built packet, or its first cut_after beats when cut_after is not negative.
  task automatic send_packet(int cut_after);
    int total;
    total = pkt_words.size();
    for (int k = 0; k < total; k++) begin
      if (k == cut_after) break;
      while ($urandom_range(99) < 20) @(negedge clk);
      rx_valid = 1'b1;
      rx_data  = pkt_words[k];
      rx_last  = (k == total - 1);
      rx_keep  = '1;
      do @(posedge clk); while (!rx_ready);
      @(negedge clk);
      rx_valid = 1'b0;
    end
  endtask

  function automatic void expect_hdr(din_kind_e kind, tag_t tag, len_t offset, len_t length);
    din_hdr_t h;
    if (hdr_log.size() == 0) begin
      fail($sformatf("no hand-over header for tag %0d", tag));
      return;
    end
    h = hdr_log.pop_front();
    if (h.kind != kind || h.tag != tag || h.offset != offset || h.length != length) begin
      fail($sformatf("hand-over header kind %0d tag %0d offset %0d length %0d, not %0d %0d %0d %0d",
                     h.kind, h.tag, h.offset, h.length, kind, tag, offset, length));
    end
  endfunction

  function automatic void expect_beat(logic [63:0] data, logic last);
    link_beat_t b;
    if (beat_log.size() == 0) begin
      fail("hand-over beat missing");
      return;
    end
    b = beat_log.pop_front();
    if (b.data != data || b.last != last) begin
      fail($sformatf("hand-over beat %h last %0d, not %h last %0d", b.data, b.last, data, last));
    end
  endfunction

  function automatic void expect_err(err_code_e code, tag_t tag);
    err_ev_t e;
    if (err_log.size() == 0) begin
      fail($sformatf("no error 0x%02h for tag %0d", code, tag));
      return;
    end
    e = err_log.pop_front();
    if (e.code != code || !e.tag_valid || e.tag != tag) begin
      fail($sformatf("error 0x%02h tag %0d valid %0d, not 0x%02h on tag %0d", e.code, e.tag,
                     e.tag_valid, code, tag));
    end
  endfunction

  function automatic void expect_answer(tag_t tag);
    if (ans_log.size() == 0) begin
      fail($sformatf("no answer for tag %0d", tag));
    end else if (ans_log.pop_front().tag != tag) begin
      fail($sformatf("answer for another tag than %0d", tag));
    end
  endfunction

  task automatic wait_rx_quiet();
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(negedge clk);
      quiet = (din_hdr_valid || din_beat_valid || !rx_ready) ? 0 : quiet + 1;
    end
  endtask

  function automatic void expect_rx_drained();
    if (hdr_log.size() != 0) fail($sformatf("%0d extra hand-over headers", hdr_log.size()));
    if (beat_log.size() != 0) fail($sformatf("%0d extra hand-over beats", beat_log.size()));
    if (ans_log.size() != 0) fail($sformatf("%0d extra answers", ans_log.size()));
    if (err_log.size() != 0) fail($sformatf("%0d extra errors, first 0x%02h", err_log.size(),
                                            err_log[0].code));
  endfunction

  // TRANSMIT TESTS
  // A Data Out ended in mid-packet: the rest of its data is still taken from the
  // segment channel, and the next packet on the link is whole.
  task automatic test_tx_data_out();
    stall_pct = 30;
    data_out(8'd1, 32'd0, 32'd256);
    wait_taken(10);
    fork
      link_reset(2);
      command(8'd2, DescScsi, DirNone, 32'd0);
    join
    data_out(8'd1, 32'd256, 32'd64);
    wait_tx_quiet();
    expect_packet(UpiuDataOut, 8'd1, 32'd256, 32'd0, 1'b1);
    expect_packet(UpiuCommand, 8'd2, 32'd0, 32'd0, 1'b0);
    expect_packet(UpiuDataOut, 8'd1, 32'd64, 32'd256, 1'b0);
    expect_command_events(8'd2, 1, 1);
  endtask

  // A Command ended after two of its beats still counts as sent and done.
  task automatic test_tx_command();
    take_budget = 2;
    command(8'd3, DescScsi, DirRead, 32'd4096);
    wait_taken(2);
    wait_cycles(3);
    link_reset(1);
    take_budget = -1;
    command(8'd0, DescNop, DirNone, 32'd0);
    wait_tx_quiet();
    expect_packet(UpiuCommand, 8'd3, 32'd0, 32'd0, 1'b1);
    expect_packet(UpiuNopOut, 8'd0, 32'd0, 32'd0, 1'b0);
    expect_command_events(8'd3, 1, 1);
    expect_command_events(8'd0, 1, 1);
  endtask

  // A Task Management Request ended after one beat, with a Command queued behind it
  task automatic test_tx_task_mgmt();
    take_budget = 1;
    fork
      task_request('{task_tag: 8'h0a, func: TmLuReset, lun: 8'h05, target_tag: 8'h00});
      command(8'd1, DescScsi, DirNone, 32'd0);
    join
    wait_taken(1);
    link_reset(3);
    take_budget = -1;
    wait_tx_quiet();
    expect_packet(UpiuTmReq, 8'h0a, 32'd0, 32'd0, 1'b1);
    expect_packet(UpiuCommand, 8'd1, 32'd0, 32'd0, 1'b0);
    expect_command_events(8'd1, 1, 1);
    if (tm_taken != 1) fail($sformatf("%0d task management requests taken", tm_taken));
  endtask

  // A Query write ended inside its data: its data is read to the end and it is done.
  task automatic test_tx_query();
    take_budget = 6;
    command(8'd2, DescQuery, DirWrite, 32'd40);
    wait_taken(6);
    link_reset(1);
    take_budget = -1;
    command(8'd3, DescScsi, DirNone, 32'd0);
    wait_tx_quiet();
    expect_packet(UpiuQueryReq, 8'd2, 32'd40, 32'd0, 1'b1);
    expect_packet(UpiuCommand, 8'd3, 32'd0, 32'd0, 1'b0);
    expect_command_events(8'd2, 1, 1);
    expect_command_events(8'd3, 1, 1);
    if (qry_open != '0) fail("Query write still open");
  endtask

  // A packet offered and not yet taken when the link is reset is sent whole later.
  task automatic test_tx_unstarted();
    take_budget = 0;
    command(8'd1, DescScsi, DirWrite, 32'd512);
    wait_cycles(6);
    link_reset(2);
    wait_cycles(4);
    take_budget = -1;
    data_out(8'd1, 32'd0, 32'd24);
    wait_tx_quiet();
    expect_packet(UpiuCommand, 8'd1, 32'd0, 32'd0, 1'b0);
    expect_packet(UpiuDataOut, 8'd1, 32'd24, 32'd0, 1'b0);
    expect_command_events(8'd1, 1, 1);
  endtask

  // A link reset between packets changes nothing.
  task automatic test_tx_idle();
    stall_pct = 20;
    data_out(8'd2, 32'd0, 32'd40);
    wait_tx_quiet();
    link_reset(2);
    data_out(8'd2, 32'd40, 32'd40);
    wait_tx_quiet();
    expect_packet(UpiuDataOut, 8'd2, 32'd40, 32'd0, 1'b0);
    expect_packet(UpiuDataOut, 8'd2, 32'd40, 32'd40, 1'b0);
  endtask

  function automatic void expect_tx_drained();
    if (tx_pkts.size() != 0) fail($sformatf("%0d extra packets on the link", tx_pkts.size()));
    if (cur_pkt.beats != 0) fail("a packet is left open on the link");
    if (dout_taken != dout_expected) begin
      fail($sformatf("%0d Data Out beats taken from the segment channel, not %0d", dout_taken,
                     dout_expected));
    end
  endfunction

  // RECEIVE TESTS
  // A Data In ended after three of its data beats hands over those beats, the
  // last of them marked last, and still moves the expected offset by its length.
  task automatic test_rx_data_in(bit stall);
    allocate(8'd1, DescScsi, DirRead, 32'd128);
    build_packet(UpiuDataIn, 8'd1, 32'd64, 32'd0, 8'h00);
    dma_stop = stall;
    send_packet(7);
    wait_cycles($urandom_range(3));
    link_reset(2);
    wait_cycles(4);
    dma_stop = 1'b0;
    build_packet(UpiuDataIn, 8'd1, 32'd64, 32'd64, 8'h00);
    send_packet(-1);
    wait_rx_quiet();
    expect_hdr(DinData, 8'd1, 32'd0, 32'd64);
    for (int k = 0; k < 3; k++) expect_beat(din_word(8'd1, k), k == 2);
    expect_hdr(DinData, 8'd1, 32'd64, 32'd64);
    for (int k = 0; k < 8; k++) expect_beat(din_word(8'd1, k), k == 7);
    expect_err(ErrRxMalformed, 8'd1);
  endtask

  // A Data In ended after its header carries nothing. It is dropped, and the
  // expected offset stays where it was.
  task automatic test_rx_data_in_header();
    allocate(8'd2, DescScsi, DirRead, 32'd64);
    build_packet(UpiuDataIn, 8'd2, 32'd64, 32'd0, 8'h00);
    send_packet(4);
    link_reset(1);
    send_packet(-1);
    wait_rx_quiet();
    expect_hdr(DinData, 8'd2, 32'd0, 32'd64);
    for (int k = 0; k < 8; k++) expect_beat(din_word(8'd2, k), k == 7);
    expect_err(ErrRxMalformed, 8'd2);
  endtask

  // A Response ended inside its header is dropped, and the next one answers.
  task automatic test_rx_header();
    allocate(8'd3, DescScsi, DirNone, 32'd0);
    build_packet(UpiuResponse, 8'd3, 32'd0, 32'd0, ScsiGood);
    send_packet(2);
    link_reset(2);
    send_packet(-1);
    wait_rx_quiet();
    expect_err(ErrRxMalformed, 8'd3);
    expect_hdr(DinRespBuf, 8'd3, 32'd0, 32'd32);
    for (int k = 0; k < 4; k++) expect_beat(pkt_words[k], k == 3);
    expect_answer(8'd3);
  endtask

  // A Response ended inside its sense data writes its response buffer padded
  // with zeros and does not answer. The next Response answers.
  task automatic test_rx_answer();
    logic [63:0] sent[$];
    allocate(8'd0, DescScsi, DirRead, 32'd512);
    build_packet(UpiuResponse, 8'd0, 32'd20, 32'd0, ScsiCheckCondition);
    sent = pkt_words;
    send_packet(5);
    link_reset(1);
    send_packet(-1);
    wait_rx_quiet();
    expect_hdr(DinRespBuf, 8'd0, 32'd0, 32'd52);
    for (int k = 0; k < 5; k++) expect_beat(sent[k], 1'b0);
    expect_beat('0, 1'b0);
    expect_beat('0, 1'b1);
    expect_err(ErrRxMalformed, 8'd0);
    expect_hdr(DinRespBuf, 8'd0, 32'd0, 32'd52);
    for (int k = 0; k < 7; k++) expect_beat(sent[k], k == 6);
    expect_answer(8'd0);
  endtask

  // A link reset between packets changes nothing.
  task automatic test_rx_idle();
    allocate(8'd1, DescScsi, DirRead, 32'd80);
    build_packet(UpiuDataIn, 8'd1, 32'd40, 32'd0, 8'h00);
    send_packet(-1);
    wait_cycles(3);
    link_reset(2);
    build_packet(UpiuDataIn, 8'd1, 32'd40, 32'd40, 8'h00);
    send_packet(-1);
    wait_rx_quiet();
    expect_hdr(DinData, 8'd1, 32'd0, 32'd40);
    for (int k = 0; k < 5; k++) expect_beat(din_word(8'd1, k), k == 4);
    expect_hdr(DinData, 8'd1, 32'd40, 32'd40);
    for (int k = 0; k < 5; k++) expect_beat(din_word(8'd1, k), k == 4);
  endtask

  // SEQUENCE
  task automatic reset_dut();
    rst_n        = 1'b0;
    cmd_go_valid = 1'b0;
    cmd_go_tag   = '0;
    tm_req_valid = 1'b0;
    tm_req       = '0;
    rx_valid     = 1'b0;
    rx_data      = '0;
    rx_keep      = '0;
    rx_last      = 1'b0;
    alloc_valid  = 1'b0;
    alloc        = '0;
    glb_cfg      = '0;
    glb_cfg.grant_limit = 3'd2;
    for (int t = 0; t < NumTags; t++) begin
      sent_count[t] = 0;
      done_count[t] = 0;
      ctx_mem[t]    = '0;
    end
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "run_tx_data_out";
    void'($urandom(seed));
    reset_dut();
    case (test_name)
      "run_tx_data_out": test_tx_data_out();
      "run_tx_command": test_tx_command();
      "run_tx_task_mgmt": test_tx_task_mgmt();
      "run_tx_query": test_tx_query();
      "run_tx_unstarted": test_tx_unstarted();
      "run_tx_idle": test_tx_idle();
      "run_rx_data_in": test_rx_data_in(1'b0);
      "run_rx_data_in_stall": test_rx_data_in(1'b1);
      "run_rx_data_in_header": test_rx_data_in_header();
      "run_rx_header": test_rx_header();
      "run_rx_answer": test_rx_answer();
      "run_rx_idle": test_rx_idle();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    expect_tx_drained();
    expect_rx_drained();
    if (link_resets == 0) fail("the link was never reset");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    #(TimeoutCycles * 10);
    $fatal(1, "timeout");
  end

endmodule
