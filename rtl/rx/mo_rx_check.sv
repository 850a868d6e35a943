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
    input logic [NumTags-1:0]                      rtt_block_i,
    input logic [NumTags-1:0]                      claimed_i,
    input logic [NumTags-1:0][GrantCountWidth-1:0] grant_count_i,

    // Decisions
    input  logic    cmd_space_i,
    output logic    cmd_valid_o,
    output rx_cmd_t cmd_o,
    input  logic    grant_space_i,
    output logic    grant_valid_o,
    output grant_t  grant_o,
    input  logic    tm_done_i,
    output logic    claim_valid_o,
    output logic    unclaim_valid_o
);

  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned LenHighWidth = LenWidth - XferLenWidth;
  localparam int unsigned LowWidth = XferLenWidth / 2;
  localparam int unsigned HighWidth = XferLenWidth - LowWidth;
  localparam logic [1:0] LastHdrBeat = 2'(HeaderBeats - 1);
  localparam logic [XferLenWidth-1:0] MaxXferLen = XferLenWidth'(MaxTransferBytes);
  localparam logic [LinkKeepWidth-1:0] FullKeep = '1;
  // Recovery marks the tags answered by a task management result two cycles
  // after the event, and the event leaves one cycle after the packet is done.
  localparam logic [1:0] TmSettle = 2'd3;
  // Beat counts are added and counted in two halves, so no carry runs the full width in one cycle.
  localparam int unsigned SegLowWidth = 16;
  localparam int unsigned RemHighWidth = BeatCountWidth - SegLowWidth;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [XferLenWidth-1:0] xfer_len_t;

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
  logic                           one_beat_hold;
  logic                           tm_open_q;  // task management answer not yet done
  logic      [               1:0] tm_settle_q;
  logic                           tm_hold;

  // Header fields
  logic      [               5:0] type_q;
  logic      [               1:0] type_high_q;
  logic                           din_q;
  logic                           rtt_q;
  logic                           resp_q;
  logic                           query_q;
  logic                           nop_q;
  logic                           reject_q;
  logic                           tm_q;
  logic                           known_q;
  logic                           type_known;
  logic                           reject_tm_q;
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
  logic      [     SegLowWidth:0] seg_low_q;  // low half of the segment beats, with its carry
  logic      [     SegLowWidth:0] total_low_q;  // the same plus the header beats
  logic      [BeatCountWidth-1:0] seg_beats_q;
  logic      [BeatCountWidth-1:0] total_beats_q;

  // Offset and length checks
  len_t                           check_len;
  logic                           count_fits;  // RTT count within the bytes left
  logic                           seg_fits;  // Data In length within the bytes left
  xfer_len_t                      len_q;
  logic                           off_match_q;
  logic                           len_ok_q;

  // Flag samples
  tag_t                           flag_tag;
  tag_idx_t                       flag_idx;
  logic                           flag_in_range;
  tag_idx_t                       tag_idx;
  logic                           fresh_q;  // flags already taken for the beat 0 at the tap
  logic                           live_q;
  logic                           done_q;
  logic                           blocked_q;
  logic                           grant_full_q;
  logic                           stale_q;  // table write for the tag after its compare

  // Body length
  logic      [BeatCountWidth-1:0] body_rem_q;
  logic                           rem_low_zero_q;  // low half of body_rem_q is zero
  logic                           body_fire;
  logic                           body_bad;
  logic                           first_bad;
  logic                           bad_seen_q;
  logic                           pkt_claim_q;

  // Receive table
  rx_row_t                        ram_row;
  rx_row_t                        ram_q;
  rx_row_t                        row;
  rx_row_t                        row_q;  // the row the compares were made against
  xfer_len_t                      alloc_len;
  rx_row_t                        alloc_row;
  rx_row_t                        fwd_row_q;
  logic                           fwd_valid_q;
  logic                           fwd_pick_q;  // copy of fwd_valid_q for the length compares
  logic                           load_q;
  logic                           rd_req;
  logic                           rd_fire;
  tag_idx_t                       rd_idx;
  logic                           wr_valid_q;
  tag_idx_t                       wr_idx_q;
  rx_row_t                        wr_row_q;
  logic                           wr_hit_rd;
  logic                           wr_hit_tag;
  logic                           wb_now;
  logic                           din_wb_q;  // a passed Data In waits for its first payload beat
  logic                           wb_valid_q;  // second half of the write-back add
  tag_idx_t                       wb_idx_q;
  logic      [        LowWidth:0] wb_next_low_q;  // low half with its carry
  logic      [        LowWidth:0] wb_rem_low_q;  // low half with its borrow
  logic      [     HighWidth-1:0] rem_high;
  logic      [     HighWidth-1:0] next_high;
  rx_row_t                        wb_row;
  logic                           hold_valid_q;
  tag_idx_t                       hold_idx_q;
  rx_row_t                        hold_row_q;

  // Decision
  logic                           hdr_complete;
  logic                           hdr_last;
  logic                           hands_over;
  logic                           kind_match;
  logic                           framing_bad;
  rx_route_e                      route;
  logic                           check_body;
  logic                           answer;
  logic                           pass_grant;
  logic                           write_back;
  logic                           late;
  logic                           tm_event;
  err_code_e                      err_code;
  logic                           err_on_tag;

  assign in_header = !body_q;
  assign hdr_beat0 = in_header && (hdr_beat_q == '0);
  assign trigger = in_header && (hdr_beat_q == LastHdrBeat || beat_i.last);

  // A one-beat packet waits a cycle at the tap so that its tag's flags can be taken.
  assign one_beat_hold = hdr_beat0 && beat_i.last && !fresh_q;

  // A packet behind a task management answer is decided only once recovery has
  // marked the tags that answer settles, so a Response that follows a successful
  // abort on the link is found late.
  assign tm_hold = tm_open_q || (tm_settle_q != '0);

  // A decision pushes one command, and for an RTT one grant, in its own cycle.
  assign trigger_space = cmd_space_i && (grant_space_i || !rtt_q || hdr_beat0);
  assign beat_ready_o = !(beat_valid_i && trigger) || (trigger_space && !one_beat_hold && !tm_hold);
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_open_q   <= 1'b0;
      tm_settle_q <= '0;
    end else begin
      if (trigger_fire && tm_event) begin
        tm_open_q <= 1'b1;
      end else if (tm_done_i) begin
        tm_open_q <= 1'b0;
      end

      if (tm_done_i) begin
        tm_settle_q <= TmSettle;
      end else if (tm_settle_q != '0) begin
        tm_settle_q <= tm_settle_q - 1'b1;
      end
    end
  end

  // HEADER CAPTURE
  // The type is decoded on the first beat, so the decision reads single flags.
  // The length under check is selected on beat 2, and the compares against the
  // table row get that cycle to themselves. Both lengths are compared and the
  // type picks a result, so the widely loaded type flag does not wait in front
  // of the compare. The forward flag picks between compares against the
  // forwarded row and the read row in the same way.
  assign check_len = rtt_q ? in_hdr.word3 : seg_len_q;
  assign count_fits = fwd_pick_q ? (in_hdr.word3[XferLenWidth-1:0] <= fwd_row_q.remaining)
                                 : (in_hdr.word3[XferLenWidth-1:0] <= ram_q.remaining);
  assign seg_fits = fwd_pick_q ? (seg_len_q[XferLenWidth-1:0] <= fwd_row_q.remaining)
                               : (seg_len_q[XferLenWidth-1:0] <= ram_q.remaining);
  assign type_known = (in_hdr.reserved0 == '0) && (in_hdr.upiu_type inside {
      UpiuDataIn, UpiuRtt, UpiuResponse, UpiuQueryResp, UpiuNopIn, UpiuReject, UpiuTmResp});

  // Header fields are taken in every cycle their beat waits at the tap, so the
  // enables do not wait for ready, and a one-beat packet has its fields by the
  // cycle it is decided. The compares of beat 2 thus see the row as it is when
  // that beat is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_q      <= '0;
      type_high_q <= '0;
      din_q       <= 1'b0;
      rtt_q       <= 1'b0;
      resp_q      <= 1'b0;
      query_q     <= 1'b0;
      nop_q       <= 1'b0;
      reject_q    <= 1'b0;
      tm_q        <= 1'b0;
      known_q     <= 1'b0;
      flags_q     <= '0;
      lun_q       <= '0;
      tag_q       <= '0;
      status_q    <= '0;
      response_q  <= '0;
    end else if (beat_valid_i && hdr_beat0) begin
      type_q <= in_hdr.upiu_type;
      type_high_q <= in_hdr.reserved0;
      din_q <= (in_hdr.upiu_type == UpiuDataIn);
      rtt_q <= (in_hdr.upiu_type == UpiuRtt);
      resp_q <= (in_hdr.upiu_type == UpiuResponse);
      query_q <= (in_hdr.upiu_type == UpiuQueryResp);
      nop_q <= (in_hdr.upiu_type == UpiuNopIn);
      reject_q <= (in_hdr.upiu_type == UpiuReject);
      tm_q <= (in_hdr.upiu_type == UpiuTmResp);
      known_q <= type_known;
      flags_q <= in_hdr.flags;
      lun_q <= in_hdr.lun;
      tag_q <= in_hdr.task_tag;
      status_q <= in_hdr.status;
      response_q <= in_hdr.response;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_len_q     <= '0;
      resp_len_q    <= '0;
      word1_q       <= '0;
      word2_q       <= '0;
      word3_q       <= '0;
      seg_zero_q    <= 1'b0;
      seg_big_q     <= 1'b0;
      count_zero_q  <= 1'b0;
      seg_low_q     <= '0;
      total_low_q   <= '0;
      seg_beats_q   <= '0;
      total_beats_q <= '0;
      reject_tm_q   <= 1'b0;
      len_q         <= '0;
      off_match_q   <= 1'b0;
      len_ok_q      <= 1'b0;
    end else if (beat_valid_i && in_header) begin
      case (hdr_beat_q)
        2'd1: begin
          seg_len_q <= in_hdr.seg_len;
          // Only an answer with a short segment is handed over, so its length
          // is added at the short width.
          resp_len_q <= LenWidth'((AnswerSegWidth + 1)'(in_hdr.seg_len[AnswerSegWidth-1:0])
                                  + (AnswerSegWidth + 1)'(HeaderBytes));
          word1_q <= in_hdr.word1;
          seg_zero_q <= (in_hdr.seg_len == '0);
          seg_big_q <= (in_hdr.seg_len[LenWidth-1:AnswerSegWidth] != '0);
          seg_low_q <= (SegLowWidth + 1)'(in_hdr.seg_len[SegLowWidth+2:3])
                       + (SegLowWidth + 1)'(|in_hdr.seg_len[2:0]);
          total_low_q <= (SegLowWidth + 1)'(in_hdr.seg_len[SegLowWidth+2:3])
                         + (SegLowWidth + 1)'(|in_hdr.seg_len[2:0])
                         + (SegLowWidth + 1)'(HeaderBeats);
        end
        2'd2: begin
          word2_q <= in_hdr.word2;
          word3_q <= in_hdr.word3;
          count_zero_q <= (in_hdr.word3 == '0);
          seg_beats_q <= {
            RemHighWidth'(seg_len_q[LenWidth-1:SegLowWidth+3]) + RemHighWidth'(seg_low_q[SegLowWidth]),
            seg_low_q[SegLowWidth-1:0]
          };
          total_beats_q <= {
            RemHighWidth'(seg_len_q[LenWidth-1:SegLowWidth+3]) + RemHighWidth'(total_low_q[SegLowWidth]),
            total_low_q[SegLowWidth-1:0]
          };
          reject_tm_q <= reject_q && (in_hdr.word2[7:0] == 8'(UpiuTmReq));
          len_q <= check_len[XferLenWidth-1:0];
          off_match_q <= (in_hdr.word2 == LenWidth'(row.next_offset));
          len_ok_q      <= (check_len[LenWidth-1:XferLenWidth] == LenHighWidth'(0))
                           && (rtt_q ? count_fits : seg_fits);
        end
        default: ;
      endcase
    end
  end

  // FLAG SAMPLES
  // Flags are taken in every header cycle, so the decision reads values one
  // cycle old, which include every update made by the previous packet's decision.
  // Only the live flag serves a header cut short after one or two beats, so only
  // it reads the tag straight from the first beat. The others read the captured
  // tag, which is in place from the second beat on.
  assign flag_tag = hdr_beat0 ? in_hdr.task_tag : tag_q;
  assign flag_idx = tag_idx_t'(flag_tag);
  assign flag_in_range = (32'(flag_tag) < NumTags);
  assign tag_idx = tag_idx_t'(tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q      <= 1'b0;
      live_q       <= 1'b0;
      done_q       <= 1'b0;
      blocked_q    <= 1'b0;
      grant_full_q <= 1'b0;
    end else begin
      fresh_q <= beat_valid_i && hdr_beat0 && !beat_fire_i;
      if (in_header) begin
        live_q <= flag_in_range && live_i[flag_idx];
        done_q <= answered_i[tag_idx] || claimed_i[tag_idx];
        blocked_q <= rtt_block_i[tag_idx];
        grant_full_q   <= (4'(grant_count_i[tag_idx]) >= 4'(grant_limit_i))
                          || (grant_count_i[tag_idx] == GrantCountWidth'(Cfg.GrantsPerTag));
      end
    end
  end

  // DECISION
  // A cut beat carries nothing, so a cut in the fourth header beat's place
  // leaves the header short.
  assign hdr_complete = (hdr_beat_q == LastHdrBeat) && !beat_i.cut;
  assign hdr_last = beat_i.last;
  assign hands_over = resp_q || query_q || reject_q;

  assign kind_match = (resp_q && row_q.kind == DescScsi)
                   || (query_q && row_q.kind == DescQuery)
                   || (nop_q && row_q.kind == DescNop)
                   || (reject_q && row_q.kind != DescBad);

  // Beat 3 is last exactly when there is no data segment.
  assign framing_bad = (hdr_last != seg_zero_q) || (hands_over && seg_big_q);

  always_comb begin
    route      = RouteDrop;
    check_body = 1'b0;
    answer     = 1'b0;
    pass_grant = 1'b0;
    write_back = 1'b0;
    late       = 1'b0;
    tm_event   = 1'b0;
    err_code   = ErrNone;
    err_on_tag = 1'b0;

    // Task management answers name a slot, not a command, so no check ties them to a tag.
    if (!hdr_complete) begin
      err_code   = ErrRxMalformed;
      err_on_tag = live_q && !tm_q;
    end else if (!known_q) begin
      err_code = ErrRxUnknownType;
    end else if (tm_q || reject_tm_q) begin
      if (framing_bad) begin
        err_code = ErrRxMalformed;
      end else begin
        check_body = 1'b1;
        tm_event   = 1'b1;
      end
    end else if (!live_q || done_q || stale_q) begin
      late = 1'b1;
    end else if (framing_bad) begin
      err_code   = ErrRxMalformed;
      err_on_tag = 1'b1;
    end else if (din_q) begin
      check_body = 1'b1;
      err_on_tag = 1'b1;
      if (row_q.dir != DirRead || row_q.kind != DescScsi) begin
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
    end else if (rtt_q) begin
      check_body = 1'b1;
      err_on_tag = 1'b1;
      if (row_q.dir != DirWrite || row_q.kind != DescScsi) begin
        err_code = ErrRxDir;
      end else if (count_zero_q) begin
        err_code = ErrRxZeroLength;
      end else if (!off_match_q) begin
        err_code = ErrRxOffset;
      end else if (!len_ok_q) begin
        err_code = ErrRxLength;
      end else if (grant_full_q) begin
        err_code = ErrRxGrantLimit;
      end else if (blocked_q) begin
        err_code = ErrRxRttAborting;
      end else begin
        err_on_tag = 1'b0;
        pass_grant = 1'b1;
        write_back = 1'b1;
      end
    end else if (!kind_match) begin
      check_body = 1'b1;
      err_code   = ErrRxAnswerKind;
      err_on_tag = 1'b1;
    end else begin
      route      = nop_q ? RouteDrop : RouteRespBuf;
      check_body = 1'b1;
      answer     = 1'b1;
    end
  end

  // OUTPUTS
  always_comb begin
    cmd_o                      = '0;
    cmd_o.route                = route;
    cmd_o.check_len            = check_body;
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
    cmd_o.tm                   = tm_event;
    cmd_o.tm_rec.slot          = tag_q[SlotWidth-1:0];
    cmd_o.tm_rec.seq           = tag_q[TagWidth-1:SlotWidth];
    cmd_o.tm_rec.rejected      = reject_q;
    cmd_o.tm_rec.service_resp  = reject_q ? 8'h00 : word2_q[7:0];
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

  assign cmd_valid_o = trigger_fire;
  assign grant_valid_o = trigger_fire && pass_grant;
  assign grant_o = '{tag: tag_q, lun: lun_q, offset: word2_q, count: word3_q};
  assign claim_valid_o = trigger_fire && answer;

  // BODY LENGTH
  // A data segment that ends early or runs long releases the answer claim as soon
  // as it is seen at the tap, before the next header of the tag can be checked.
  assign body_fire = beat_fire_i && body_q;
  assign body_bad = body_fire && ((body_rem_q == '0) || beat_i.cut
                                   || (beat_i.last && body_rem_q != BeatCountWidth'(1)));
  assign first_bad = body_bad && !bad_seen_q;
  assign unclaim_valid_o = first_bad && pkt_claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_rem_q     <= '0;
      rem_low_zero_q <= 1'b1;
      bad_seen_q     <= 1'b0;
      pkt_claim_q    <= 1'b0;
    end else begin
      if (beat_fire_i && in_header && hdr_beat_q == LastHdrBeat) begin
        body_rem_q     <= seg_beats_q;
        rem_low_zero_q <= (seg_beats_q[SegLowWidth-1:0] == '0);
      end else if (body_fire && body_rem_q != '0) begin
        body_rem_q <= {
          body_rem_q[BeatCountWidth-1:SegLowWidth] - RemHighWidth'(rem_low_zero_q),
          body_rem_q[SegLowWidth-1:0] - 1'b1
        };
        rem_low_zero_q <= (body_rem_q[SegLowWidth-1:0] == SegLowWidth'(1));
      end

      if (body_fire && beat_i.last) begin
        bad_seen_q <= 1'b0;
      end else if (body_bad) begin
        bad_seen_q <= 1'b1;
      end

      if (body_fire && beat_i.last) begin
        pkt_claim_q <= 1'b0;
      end else if (claim_valid_o && !beat_i.last) begin
        pkt_claim_q <= 1'b1;
      end
    end
  end

  // RECEIVE TABLE
  assign alloc_len = (alloc_i.exp_len > LenWidth'(MaxXferLen)) ? MaxXferLen
                                                                 : alloc_i.exp_len[XferLenWidth-1:0];
  assign alloc_row = '{
          kind: alloc_i.kind,
          dir: alloc_i.dir,
          remaining: alloc_len,
          next_offset: '0
      };

  // WRITE-BACK
  // The new offset and remaining count are added in two halves on consecutive
  // cycles, because a 26-bit add does not fit one cycle beside its select. The
  // operands stay put until the next packet's beat 2, at least three cycles on.
  // A Data In writes back when its first payload beat is taken, and not at all
  // when a cut beat comes in its place, because then it carries no data and is
  // dropped like a header-only packet.
  assign wb_now = (trigger_fire && write_back && !din_q)
               || (din_wb_q && beat_fire_i && !beat_i.cut);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      din_wb_q   <= 1'b0;
    end else begin
      wb_valid_q <= wb_now;
      if (trigger_fire) begin
        din_wb_q <= write_back && din_q;
      end else if (beat_fire_i) begin
        din_wb_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_now) begin
      wb_idx_q <= tag_idx;
      wb_next_low_q <= (LowWidth + 1)'(row_q.next_offset[LowWidth-1:0])
                     + (LowWidth + 1)'(len_q[LowWidth-1:0]);
      wb_rem_low_q  <= (LowWidth + 1)'(row_q.remaining[LowWidth-1:0])
                     - (LowWidth + 1)'(len_q[LowWidth-1:0]);
    end
  end

  assign rem_high = row_q.remaining[XferLenWidth-1:LowWidth] - len_q[XferLenWidth-1:LowWidth]
                    - HighWidth'(wb_rem_low_q[LowWidth]);
  assign next_high = row_q.next_offset[XferLenWidth-1:LowWidth] + len_q[XferLenWidth-1:LowWidth]
                     + HighWidth'(wb_next_low_q[LowWidth]);
  assign wb_row = '{
          kind: row_q.kind,
          dir: row_q.dir,
          remaining: {rem_high, wb_rem_low_q[LowWidth-1:0]},
          next_offset: {next_high, wb_next_low_q[LowWidth-1:0]}
      };

  // TABLE WRITE PORT
  // The table is written from one register. An allocation that meets a
  // write-back waits a cycle in a hold register, and allocation is refused while
  // it waits. Write-backs are at least four cycles apart, so one entry is enough.
  assign alloc_ready_o = !hold_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      hold_valid_q <= 1'b0;
      load_q       <= 1'b0;
    end else begin
      wr_valid_q   <= wb_valid_q || alloc_valid_i || hold_valid_q;
      hold_valid_q <= wb_valid_q && alloc_valid_i;
      load_q       <= rd_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      hold_idx_q <= tag_idx_t'(alloc_i.tag);
      hold_row_q <= alloc_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_valid_q) begin
      wr_idx_q <= wb_idx_q;
      wr_row_q <= wb_row;
    end else if (hold_valid_q) begin
      wr_idx_q <= hold_idx_q;
      wr_row_q <= hold_row_q;
    end else if (alloc_valid_i) begin
      wr_idx_q <= tag_idx_t'(alloc_i.tag);
      wr_row_q <= alloc_row;
    end
  end

  // The read is offered while a first beat waits at the tap, and the row is the
  // one read in the cycle that beat is taken.
  assign rd_req  = beat_valid_i && hdr_beat0 && (32'(in_hdr.task_tag) < NumTags);
  assign rd_idx  = tag_idx_t'(in_hdr.task_tag);
  assign rd_fire = rd_req && beat_fire_i;

  mo_ram_2p #(
      .Width($bits(rx_row_t)),
      .Depth(NumTags)
  ) u_table (
      .clk_i    (clk_i),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_idx),
      .rd_data_o(ram_row),
      .wr_req_i (wr_valid_q),
      .wr_addr_i(wr_idx_q),
      .wr_data_i(wr_row_q)
  );

  // FORWARDING
  // A write in the read cycle or later is kept beside the registered read data
  // and wins over it, so two packets of one tag a header apart see each other.
  assign wr_hit_rd = wr_valid_q && (wr_idx_q == rd_idx);
  assign wr_hit_tag = wr_valid_q && (wr_idx_q == tag_idx);
  assign row = fwd_valid_q ? fwd_row_q : ram_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_pick_q  <= 1'b0;
      stale_q     <= 1'b0;
    end else if (rd_fire) begin
      fwd_valid_q <= wr_hit_rd;
      fwd_pick_q  <= wr_hit_rd;
      stale_q     <= 1'b0;
    end else if (beat_fire_i && hdr_beat0) begin
      fwd_valid_q <= 1'b0;
      fwd_pick_q  <= 1'b0;
      stale_q     <= 1'b0;
    end else if (wr_hit_tag) begin
      fwd_valid_q <= 1'b1;
      fwd_pick_q  <= 1'b1;
      if (in_header && (hdr_beat_q == LastHdrBeat || (hdr_beat_q == 2'd2 && beat_fire_i))) begin
        stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_q) begin
      ram_q <= ram_row;
    end
    if (beat_valid_i && in_header && hdr_beat_q == 2'd2) begin
      row_q <= row;
    end
    if (rd_fire ? wr_hit_rd : wr_hit_tag) begin
      fwd_row_q <= wr_row_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); hold_free_a :
  assert property (hold_valid_q |-> !wb_valid_q && !alloc_valid_i);
  wb_operands_a :
  assert property (wb_valid_q |-> $stable(row_q) && $stable(len_q));
  fwd_copy_a :
  assert property (fwd_pick_q == fwd_valid_q);
  rem_low_zero_a :
  assert property (rem_low_zero_q == (body_rem_q[SegLowWidth-1:0] == '0));
  beats_split_a :
  assert property (in_header && hdr_beat_q == LastHdrBeat |->
                   seg_beats_q == BeatCountWidth'(seg_len_q[LenWidth-1:3])
                                  + BeatCountWidth'(|seg_len_q[2:0])
                   && total_beats_q == seg_beats_q + BeatCountWidth'(HeaderBeats));
  alloc_ready_a :
  assert property (alloc_valid_i |-> alloc_ready_o);
  trigger_space_a :
  assert property (trigger_fire |-> trigger_space);
  offset_fresh_a :
  assert property (wb_now |-> !wr_hit_tag);
  tm_one_open_a :
  assert property (tm_done_i |-> tm_open_q && !(trigger_fire && tm_event));
  tm_held_a :
  assert property (trigger_fire |-> !tm_hold);
  one_beat_flags_a :
  assert property (trigger_fire && hdr_beat0 |-> fresh_q);
  unclaim_pending_a :
  assert property (unclaim_valid_o |-> !claim_valid_o);
  grant_once_a :
  assert property (grant_valid_o |-> cmd_valid_o);
  grant_scsi_write_a :
  assert property (grant_valid_o |-> row_q.kind == DescScsi && row_q.dir == DirWrite);
  data_scsi_read_a :
  assert property (trigger_fire && route == RouteData |-> row_q.kind == DescScsi && row_q.dir == DirRead);
  write_back_range_a :
  assert property (wb_now |-> 32'(len_q) <= 32'(row_q.remaining));
  tm_unchecked_a :
  assert property (trigger_fire && tm_event |-> !late && !write_back && route == RouteDrop);

  // Cut beats
  cut_not_first_a :
  assert property (beat_valid_i && beat_i.cut |-> beat_i.last && !hdr_beat0 && beat_i.data == '0);
  cut_header_short_a :
  assert property (trigger_fire && beat_i.cut |-> err_code == ErrRxMalformed && route == RouteDrop
                   && !write_back && !answer && !tm_event);
  cut_body_bad_a :
  assert property (body_fire && beat_i.cut |-> body_bad);
  din_wb_payload_a :
  assert property (din_wb_q |-> body_q && body_rem_q == seg_beats_q);
  din_wb_operands_a :
  assert property (din_wb_q |-> $stable(row_q) && $stable(len_q));
  din_wb_once_a :
  assert property (din_wb_q && beat_fire_i |=> !din_wb_q);
`endif

endmodule
