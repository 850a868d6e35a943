// Receive header capture, receive table lookup and per-packet checks.
module mo_rx_check
  import mo_pkg::*;
  import mo_rx_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned GrantCountWidth = $clog2(Cfg.GrantsPerTag + 1)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] grant_limit_i,

    // Stream tap
    input  logic     beat_valid_i,
    output logic     beat_ready_o,
    input  logic     beat_fire_i,
    input  rx_beat_t beat_i,

    // Allocation
    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    // The table keeps the kind, direction and length of an allocation.
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_t alloc_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tag state
    input logic [NumTags-1:0]                      live_i,
    input logic [NumTags-1:0]                      answered_i,
    input logic [NumTags-1:0]                      aborting_i,
    input logic [NumTags-1:0]                      claimed_i,
    input logic [NumTags-1:0][GrantCountWidth-1:0] grant_count_i,

    // Decisions
    input  logic    cmd_space_i,
    output logic    cmd_valid_o,
    output rx_cmd_t cmd_o,
    input  logic    grant_space_i,
    output logic    grant_valid_o,
    output grant_t  grant_o,
    output logic    claim_valid_o,
    output logic    unclaim_valid_o
);

  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam logic [1:0] LastHdrBeat = 2'(HeaderBeats - 1);
  localparam logic [XferLenWidth-1:0] MaxXferLen = XferLenWidth'(MaxTransferBytes);
  localparam logic [LinkKeepWidth-1:0] FullKeep = '1;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // Each header field is read on the beat that carries it.
  // Bytes 24 to 31 and byte 5 are never checked.
  // verilator lint_off UNUSEDSIGNAL
  upiu_hdr_t in_hdr;
  // verilator lint_on UNUSEDSIGNAL
  assign in_hdr = upiu_hdr_t'({HeaderBeats{beat_i.data}});

  // HEADER BEAT COUNT
  logic      [               1:0] hdr_beat_q;
  logic                           body_q;
  logic                           in_header;
  logic                           hdr_beat0;
  logic                           trigger;
  logic                           trigger_space;
  logic                           trigger_fire;

  // Header fields
  logic      [               5:0] type_q;
  logic                           rtt_q;
  logic      [               1:0] type_high_q;
  logic      [               7:0] flags_q;
  lun_t                           lun_q;
  tag_t                           tag_q;
  logic      [               7:0] status_q;
  logic      [               7:0] response_q;
  len_t                           seg_len_q;
  len_t                           resp_len_q;  // header and data segment, for the response buffer
  len_t                           word1_q;
  len_t                           word2_q;
  len_t                           word3_q;
  logic                           seg_zero_q;
  logic                           seg_big_q;
  logic                           count_zero_q;
  logic      [BeatCountWidth-1:0] seg_beats_q;
  logic      [BeatCountWidth-1:0] total_beats_q;

  // Checks
  logic      [        LenWidth:0] sum;
  logic      [        LenWidth:0] sum_q;
  logic                           off_match_q;
  logic                           len_ok_q;
  logic                           decide_q;
  logic                           hdr_complete_q;
  logic                           hdr_last_q;
  tag_t                           flag_tag;
  tag_idx_t                       flag_idx;
  logic                           flag_in_range;
  logic                           live_q;
  logic                           done_q;
  logic                           aborting_q;
  logic                           grant_full_q;

  // Body length
  logic      [BeatCountWidth-1:0] body_rem_q;
  logic                           body_fire;
  logic                           body_bad;
  logic                           first_bad;
  logic                           bad_seen_q;
  logic                           pkt_claim_q;

  // Receive table
  rx_row_t                        row_q;
  rx_row_t                        ram_row;
  rx_row_t                        alloc_row;
  rx_row_t                        bypass_row_q;
  logic                           bypass_q;
  logic                           load_q;
  logic                           rd_req;
  tag_idx_t                       rd_idx;
  logic                           wr_req;
  tag_idx_t                       wr_idx;
  rx_row_t                        wr_row;
  logic                           patch;
  logic                           wb_valid_q;
  tag_idx_t                       wb_idx_q;
  rx_row_t                        wb_row_q;
  logic                           alloc_ready_q;

  // Decision
  logic                           is_din;
  logic                           is_rtt;
  logic                           is_resp;
  logic                           is_query;
  logic                           is_nop;
  logic                           is_reject;
  logic                           is_tm;
  logic                           known;
  logic                           reject_tm;
  logic                           hands_over;
  logic                           kind_match;
  logic                           framing_bad;
  rx_route_e                      route;
  logic                           check_len;
  logic                           answer;
  logic                           pass_grant;
  logic                           write_back;
  logic                           late;
  err_code_e                      err_code;
  logic                           err_on_tag;

  assign in_header = !body_q;
  assign hdr_beat0 = in_header && (hdr_beat_q == '0);
  assign trigger = in_header && (hdr_beat_q == LastHdrBeat || beat_i.last);

  // A decision pushes one command, and for an RTT one grant, in the next cycle.
  assign trigger_space = cmd_space_i && (grant_space_i || hdr_beat0 || type_q != UpiuRtt);
  assign beat_ready_o = !(beat_valid_i && trigger) || trigger_space;
  assign trigger_fire = beat_fire_i && trigger;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_beat_q <= '0;
      body_q     <= 1'b0;
    end else if (beat_fire_i) begin
      if (beat_i.last) begin
        hdr_beat_q <= '0;
        body_q     <= 1'b0;
      end else if (in_header && hdr_beat_q == LastHdrBeat) begin
        body_q <= 1'b1;
      end else if (in_header) begin
        hdr_beat_q <= hdr_beat_q + 1'b1;
      end
    end
  end

  // HEADER CAPTURE
  // The RTT flag is kept from the first beat, so the offset sum starts from a
  // flip-flop select rather than a type decode.
  assign sum = {1'b0, in_hdr.word2} + {1'b0, rtt_q ? in_hdr.word3 : seg_len_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_q        <= '0;
      rtt_q         <= 1'b0;
      type_high_q   <= '0;
      flags_q       <= '0;
      lun_q         <= '0;
      tag_q         <= '0;
      status_q      <= '0;
      response_q    <= '0;
      seg_len_q     <= '0;
      resp_len_q    <= '0;
      word1_q       <= '0;
      word2_q       <= '0;
      word3_q       <= '0;
      seg_zero_q    <= 1'b0;
      seg_big_q     <= 1'b0;
      count_zero_q  <= 1'b0;
      seg_beats_q   <= '0;
      total_beats_q <= '0;
      sum_q         <= '0;
      off_match_q   <= 1'b0;
    end else if (beat_fire_i && in_header) begin
      case (hdr_beat_q)
        2'd0: begin
          type_q      <= in_hdr.upiu_type;
          rtt_q       <= in_hdr.upiu_type == UpiuRtt;
          type_high_q <= in_hdr.reserved0;
          flags_q     <= in_hdr.flags;
          lun_q       <= in_hdr.lun;
          tag_q       <= in_hdr.task_tag;
          status_q    <= in_hdr.status;
          response_q  <= in_hdr.response;
        end
        2'd1: begin
          seg_len_q <= in_hdr.seg_len;
          resp_len_q <= LenWidth'(HeaderBytes) + in_hdr.seg_len;
          word1_q <= in_hdr.word1;
          seg_zero_q <= (in_hdr.seg_len == '0);
          seg_big_q <= (in_hdr.seg_len[LenWidth-1:AnswerSegWidth] != '0);
          seg_beats_q <= BeatCountWidth'(in_hdr.seg_len[LenWidth-1:3])
                         + BeatCountWidth'(|in_hdr.seg_len[2:0]);
        end
        2'd2: begin
          word2_q       <= in_hdr.word2;
          word3_q       <= in_hdr.word3;
          count_zero_q  <= (in_hdr.word3 == '0);
          total_beats_q <= seg_beats_q + BeatCountWidth'(HeaderBeats);
          sum_q         <= sum;
          off_match_q   <= (in_hdr.word2 == LenWidth'(row_q.next_offset));
        end
        default: ;
      endcase
    end
  end

  // The length compare gets its own stage, and the decision comes at least a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_ok_q <= 1'b0;
    end else begin
      len_ok_q <= (sum_q <= {{(LenWidth + 1 - XferLenWidth) {1'b0}}, row_q.exp_len});
    end
  end

  // FLAG SAMPLES
  assign flag_tag = hdr_beat0 ? in_hdr.task_tag : tag_q;
  assign flag_idx = tag_idx_t'(flag_tag);
  assign flag_in_range = (32'(flag_tag) < NumTags);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q       <= 1'b0;
      hdr_complete_q <= 1'b0;
      hdr_last_q     <= 1'b0;
      live_q         <= 1'b0;
      done_q         <= 1'b0;
      aborting_q     <= 1'b0;
      grant_full_q   <= 1'b0;
    end else begin
      decide_q <= trigger_fire;
      if (trigger_fire) begin
        hdr_complete_q <= (hdr_beat_q == LastHdrBeat);
        hdr_last_q <= beat_i.last;
        live_q <= flag_in_range && live_i[flag_idx];
        done_q <= answered_i[flag_idx] || claimed_i[flag_idx];
        aborting_q <= aborting_i[flag_idx];
        grant_full_q   <= (4'(grant_count_i[flag_idx]) >= 4'(grant_limit_i))
                          || (grant_count_i[flag_idx] == GrantCountWidth'(Cfg.GrantsPerTag));
      end
    end
  end

  // DECISION
  assign is_din = (type_q == UpiuDataIn);
  assign is_rtt = (type_q == UpiuRtt);
  assign is_resp = (type_q == UpiuResponse);
  assign is_query = (type_q == UpiuQueryResp);
  assign is_nop = (type_q == UpiuNopIn);
  assign is_reject = (type_q == UpiuReject);
  assign is_tm = (type_q == UpiuTmResp);
  assign known = (type_high_q == '0)
              && (is_din || is_rtt || is_resp || is_query || is_nop || is_reject || is_tm);
  assign reject_tm = is_reject && (word2_q[7:0] == 8'(UpiuTmReq));
  assign hands_over = is_resp || is_query || is_reject;

  assign kind_match = (is_resp && row_q.kind == DescScsi)
                   || (is_query && row_q.kind == DescQuery)
                   || (is_nop && row_q.kind == DescNop)
                   || (is_reject && row_q.kind != DescBad);

  // Beat 3 is last exactly when there is no data segment.
  assign framing_bad = (hdr_last_q != seg_zero_q) || (hands_over && seg_big_q);

  always_comb begin
    route      = RouteDrop;
    check_len  = 1'b0;
    answer     = 1'b0;
    pass_grant = 1'b0;
    write_back = 1'b0;
    late       = 1'b0;
    err_code   = ErrNone;
    err_on_tag = 1'b0;

    if (!hdr_complete_q) begin
      err_code   = ErrRxMalformed;
      err_on_tag = live_q;
    end else if (!known) begin
      err_code = ErrRxUnknownType;
    end else if (is_tm || reject_tm) begin
      err_code = ErrRxUnexpected;
    end else if (!live_q || done_q) begin
      late = 1'b1;
    end else if (framing_bad) begin
      err_code   = ErrRxMalformed;
      err_on_tag = 1'b1;
    end else if (is_din) begin
      check_len  = 1'b1;
      err_on_tag = 1'b1;
      if (row_q.dir != DirRead) begin
        err_code = ErrRxDir;
      end else if (seg_zero_q) begin
        err_code = ErrRxZeroLength;
      end else if (!off_match_q) begin
        err_code = ErrRxOffset;
      end else if (!len_ok_q) begin
        err_code = ErrRxLength;
      end else begin
        err_on_tag = 1'b0;
        route      = RouteData;
        write_back = 1'b1;
      end
    end else if (is_rtt) begin
      check_len  = 1'b1;
      err_on_tag = 1'b1;
      if (row_q.dir != DirWrite) begin
        err_code = ErrRxDir;
      end else if (count_zero_q) begin
        err_code = ErrRxZeroLength;
      end else if (!off_match_q) begin
        err_code = ErrRxOffset;
      end else if (!len_ok_q) begin
        err_code = ErrRxLength;
      end else if (grant_full_q) begin
        err_code = ErrRxGrantLimit;
      end else if (aborting_q) begin
        err_code = ErrRxRttAborting;
      end else begin
        err_on_tag = 1'b0;
        pass_grant = 1'b1;
        write_back = 1'b1;
      end
    end else if (!kind_match) begin
      check_len  = 1'b1;
      err_code   = ErrRxAnswerKind;
      err_on_tag = 1'b1;
    end else begin
      route     = is_nop ? RouteDrop : RouteRespBuf;
      check_len = 1'b1;
      answer    = 1'b1;
    end
  end

  // OUTPUTS
  always_comb begin
    cmd_o                      = '0;
    cmd_o.route                = route;
    cmd_o.check_len            = check_len;
    cmd_o.total_beats          = total_beats_q;
    cmd_o.tail_keep            = (seg_len_q[2:0] == '0) ? FullKeep : ~(FullKeep << seg_len_q[2:0]);
    cmd_o.din_hdr.tag          = tag_q;
    cmd_o.answer               = answer;
    cmd_o.answer_rec.tag       = tag_q;
    cmd_o.answer_rec.upiu_type = upiu_type_e'(type_q);
    cmd_o.answer_rec.status    = status_q;
    cmd_o.answer_rec.response  = response_q;
    cmd_o.answer_rec.flags     = flags_q;
    cmd_o.answer_rec.residual  = word1_q;
    cmd_o.tag                  = tag_q;
    cmd_o.type_byte            = {type_high_q, type_q};
    cmd_o.late                 = late;
    cmd_o.err_code             = err_code;
    cmd_o.err_on_tag           = err_on_tag;
    if (route == RouteRespBuf) begin
      cmd_o.din_hdr.kind   = DinRespBuf;
      cmd_o.din_hdr.offset = '0;
      cmd_o.din_hdr.length = resp_len_q;
    end else begin
      cmd_o.din_hdr.kind   = DinData;
      cmd_o.din_hdr.offset = word2_q;
      cmd_o.din_hdr.length = seg_len_q;
    end
  end

  assign cmd_valid_o = decide_q;
  assign grant_valid_o = decide_q && pass_grant;
  assign grant_o = '{tag: tag_q, lun: lun_q, offset: word2_q, count: word3_q};
  assign claim_valid_o = decide_q && answer && !first_bad;

  // BODY LENGTH
  // A data segment that ends early or runs long releases the answer claim as soon
  // as it is seen at the tap, before the next header of the tag can be checked.
  assign body_fire = beat_fire_i && body_q;
  assign body_bad = body_fire && ((body_rem_q == '0)
                                   || (beat_i.last && body_rem_q != BeatCountWidth'(1)));
  assign first_bad = body_bad && !bad_seen_q;
  assign unclaim_valid_o = first_bad && pkt_claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_rem_q  <= '0;
      bad_seen_q  <= 1'b0;
      pkt_claim_q <= 1'b0;
    end else begin
      if (beat_fire_i && in_header && hdr_beat_q == LastHdrBeat) begin
        body_rem_q <= seg_beats_q;
      end else if (body_fire && body_rem_q != '0) begin
        body_rem_q <= body_rem_q - 1'b1;
      end

      if (body_fire && beat_i.last) begin
        bad_seen_q <= 1'b0;
      end else if (body_bad) begin
        bad_seen_q <= 1'b1;
      end

      if (body_fire && beat_i.last) begin
        pkt_claim_q <= 1'b0;
      end else if (claim_valid_o && !hdr_last_q) begin
        pkt_claim_q <= 1'b1;
      end
    end
  end

  // RECEIVE TABLE
  assign alloc_row = '{
          kind: alloc_i.kind,
          dir: alloc_i.dir,
          exp_len:
          (
          alloc_i.exp_len > LenWidth'(MaxXferLen)
          ) ?
          MaxXferLen
          :
          XferLenWidth
          '(
          alloc_i.exp_len
          ),
          next_offset: '0
      };

  // Write-backs take the port first, and allocation waits for the next cycle.
  assign wr_req = wb_valid_q || alloc_valid_i;
  assign wr_idx = wb_valid_q ? wb_idx_q : tag_idx_t'(alloc_i.tag);
  assign wr_row = wb_valid_q ? wb_row_q : alloc_row;
  assign alloc_ready_o = alloc_ready_q;

  assign rd_req = beat_fire_i && hdr_beat0 && (32'(in_hdr.task_tag) < NumTags);
  assign rd_idx = tag_idx_t'(in_hdr.task_tag);

  mo_ram_2p #(
      .Width($bits(rx_row_t)),
      .Depth(NumTags)
  ) u_table (
      .clk_i    (clk_i),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_idx),
      .rd_data_o(ram_row),
      .wr_req_i (wr_req),
      .wr_addr_i(wr_idx),
      .wr_data_i(wr_row)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q    <= 1'b0;
      alloc_ready_q <= 1'b0;
      load_q        <= 1'b0;
    end else begin
      wb_valid_q    <= decide_q && write_back;
      alloc_ready_q <= !(decide_q && write_back);
      load_q        <= rd_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_q && write_back) begin
      wb_idx_q <= tag_idx_t'(tag_q);
      wb_row_q <= '{
          kind: row_q.kind,
          dir: row_q.dir,
          exp_len: row_q.exp_len,
          next_offset: sum_q[XferLenWidth-1:0]
      };
    end
  end

  // Every table write reaches the row under check, including one made in the read cycle.
  assign patch = wr_req && (wr_idx == tag_idx_t'(tag_q));

  always_ff @(posedge clk_i) begin
    if (rd_req) begin
      bypass_q     <= wr_req && (wr_idx == rd_idx);
      bypass_row_q <= wr_row;
    end
    if (patch) begin
      row_q <= wr_row;
    end else if (load_q) begin
      row_q <= bypass_q ? bypass_row_q : ram_row;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); port_shared_a :
  assert property (!(wb_valid_q && alloc_valid_i));
  alloc_ready_a :
  assert property (alloc_valid_i |-> alloc_ready_o);
  trigger_space_a :
  assert property (trigger_fire |-> trigger_space);
  offset_fresh_a :
  assert property (beat_fire_i && in_header && hdr_beat_q == 2'd2 |-> !(wb_valid_q && patch));
  decide_gap_a :
  assert property (decide_q |-> !$past(decide_q) || $past(hdr_beat0));
  unclaim_pending_a :
  assert property (unclaim_valid_o |-> !claim_valid_o);
  grant_once_a :
  assert property (grant_valid_o |-> cmd_valid_o);
  write_back_range_a :
  assert property (wb_valid_q |-> wb_row_q.next_offset <= wb_row_q.exp_len);
`endif

endmodule
