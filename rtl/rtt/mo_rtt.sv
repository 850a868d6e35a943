// RTT write engine that turns grants into Data Out segments and reads their bytes.
module mo_rtt
  import mo_pkg::*;
  import mo_rtt_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg
) (
    input logic     clk_i,
    input logic     rst_ni,
    // Only the Data Out segment size is used here.
    // verilator lint_off UNUSEDSIGNAL
    input glb_cfg_t glb_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Grants from the receive parser
    input  logic   grant_valid_i,
    output logic   grant_ready_o,
    input  grant_t grant_i,
    output logic   grant_done_valid_o,
    output tag_t   grant_done_tag_o,
    output logic   grant_lost_valid_o,
    output tag_t   grant_lost_tag_o,

    // Local grant of a parked Query write
    input  logic   qry_grant_valid_i,
    output logic   qry_grant_ready_o,
    input  grant_t qry_grant_i,

    // Tag state
    input logic [Cfg.NumTags-1:0] answered_i,
    input logic [Cfg.NumTags-1:0] aborting_i,

    // Data Out reads
    output logic          dout_rd_valid_o,
    input  logic          dout_rd_ready_i,
    output dout_rd_req_t  dout_rd_o,
    input  logic          dout_data_valid_i,
    input  dout_rd_data_t dout_data_i,

    // Segments to the transmit builder
    output logic       dout_seg_valid_o,
    input  logic       dout_seg_ready_i,
    output dout_seg_t  dout_seg_o,
    output logic       dout_beat_valid_o,
    input  logic       dout_beat_ready_i,
    output dout_beat_t dout_beat_o,

    // Errors
    output logic     tag_err_valid_o,
    output tag_err_t tag_err_o,
    output logic     err_valid_o,
    output err_ev_t  err_o
);

  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned SlotBytes = AxiStrbWidth;
  localparam int unsigned NumSlots = Cfg.DoutBufBytes / SlotBytes;
  localparam int unsigned SpaceWidth = $clog2(NumSlots + 1);
  // One row stays unreserved, so a partial row write never lands on unread bytes.
  localparam int unsigned UsableSlots = NumSlots - 2;
  localparam int unsigned ReqBytes = 512;
  localparam int unsigned ReqShift = $clog2(ReqBytes);
  localparam int unsigned SlotShift = $clog2(SlotBytes);
  localparam int unsigned ReqSlots = ReqBytes / SlotBytes;
  localparam int unsigned ReqSlotWidth = $clog2(ReqSlots + 1);
  localparam int unsigned ReqLenWidth = ReqShift + 1;
  localparam int unsigned MinSegBytes = 64;

  // Buffer slots taken by the first request of a remainder
  function automatic logic [ReqSlotWidth-1:0] first_slots(input seg_len_t length);
    logic [ReqLenWidth-1:0] tail;
    tail = {1'b0, length[ReqShift-1:0]} + ReqLenWidth'(SlotBytes - 1);
    return (|length[DoutSegWidth-1:ReqShift]) ? ReqSlotWidth'(ReqSlots)
                                              : ReqSlotWidth'(tail >> SlotShift);
  endfunction

  // SEGMENT ARITHMETIC
  // A segment step is at most 18 bits wide (twice DOUT_SEG). The sums ahead of
  // the cursor are kept with only their low 18 bits added and the carry or
  // borrow into the upper bits held beside them, and the upper bits take it
  // when the sum is next used. No stage then holds more than an 18-bit add.
  localparam int unsigned StepWidth = DoutSegWidth + 1;
  localparam int unsigned HighWidth = LenWidth - StepWidth;

  typedef logic [StepWidth-1:0] step_t;

  // Sum with its upper bits not yet carried into
  typedef struct packed {
    logic [HighWidth-1:0] high;
    logic                 carry;  // borrow for a remainder
    step_t                low;
  } part_t;

  function automatic part_t part_add(input len_t base, input step_t step);
    part_t part;
    part.high = base[LenWidth-1:StepWidth];
    {part.carry, part.low} = {1'b0, base[StepWidth-1:0]} + {1'b0, step};
    return part;
  endfunction

  function automatic part_t part_sub(input len_t base, input step_t step);
    part_t part;
    part.high = base[LenWidth-1:StepWidth];
    {part.carry, part.low} = {1'b0, base[StepWidth-1:0]} - {1'b0, step};
    return part;
  endfunction

  function automatic len_t sum_of(input part_t part);
    return {part.high + HighWidth'(part.carry), part.low};
  endfunction

  function automatic len_t rem_of(input part_t part);
    return {part.high - HighWidth'(part.carry), part.low};
  endfunction

  // A remainder's upper bits are non-zero unless they equal the borrow.
  function automatic logic rem_above(input part_t part, input step_t step);
    return (part.high != HighWidth'(part.carry)) || (part.low > step);
  endfunction

  function automatic logic len_above(input len_t base, input step_t step);
    return (|base[LenWidth-1:StepWidth]) || (base[StepWidth-1:0] > step);
  endfunction

  // TAG STOP VECTOR
  logic [NumTags-1:0] ended_q;  // answered or aborting
  logic [NumTags-1:0] failed_q;
  logic [NumTags-1:0] ended_next;
  logic [NumTags-1:0] failed_next;
  logic [NumTags-1:0] stop;
  logic               fail_valid;
  tag_t               fail_tag;
  logic [NumTags-1:0] fail_set;
  tag_t               cur_tag_q;
  tag_t               cur_tag_mark_q;  // copy for the fail mark
  tag_t               cur_tag_stop_q;  // copy for the stop lookup
  logic               empty_open;
  logic               cur_query_q;

  // A read error marks the tag until its answer, which then holds the stop on its own.
  // A grant discarded before all its reads were issued marks the tag too, because the
  // DMA walks each tag's offsets without gaps.
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      fail_set[t] = (fail_valid && (fail_tag == tag_t'(t)))
          || (empty_open && !cur_query_q && (cur_tag_mark_q == tag_t'(t)));
    end
  end

  // The answer and abort flags are registered, so a stop takes effect a cycle after
  // the flag rises. Both the segment opener and the reader act only at segment
  // boundaries, which the rule for discarding grants allows.
  assign ended_next  = answered_i | aborting_i;
  assign failed_next = (failed_q | fail_set) & ~answered_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q  <= '0;
      failed_q <= '0;
    end else begin
      ended_q  <= ended_next;
      failed_q <= failed_next;
    end
  end

  assign stop = ended_q | failed_q;

  // CONFIGURATION
  seg_len_t max_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_seg_q <= seg_len_t'(MinSegBytes);
    end else if (glb_cfg_i.max_dout_seg < seg_len_t'(MinSegBytes)) begin
      max_seg_q <= seg_len_t'(MinSegBytes);
    end else begin
      max_seg_q <= {glb_cfg_i.max_dout_seg[DoutSegWidth-1:3], 3'b000};
    end
  end

  // GRANT QUEUE
  localparam int unsigned GrantCountWidth = $clog2(Cfg.NumGrants + 1);

  logic                             grant_head_valid;
  logic                             grant_pop;
  logic                             grant_direct;
  logic                             grant_in_valid;
  logic                             grant_in_ready;
  rtt_grant_t                       grant_in;
  rtt_grant_t                       grant_head;
  rtt_grant_t                       grant_next;
  // verilator lint_off UNUSEDSIGNAL
  logic       [GrantCountWidth-1:0] grant_count;  // not needed, ready marks full
  // verilator lint_on UNUSEDSIGNAL
  logic                             cur_valid_q;

  // The local grant of a Query write goes first. It comes at most once per
  // Query write, so the receive parser is never held off for long.
  assign grant_in_valid = qry_grant_valid_i || grant_valid_i;
  assign grant_in.grant = qry_grant_valid_i ? qry_grant_i : grant_i;
  assign grant_in.query = qry_grant_valid_i;
  assign grant_ready_o = grant_in_ready && !qry_grant_valid_i;
  assign qry_grant_ready_o = grant_in_ready;

  // A grant that finds the cursor idle and the queue empty skips the queue and
  // loads the cursor at once, which takes two cycles off the first read. A local
  // grant always goes through the queue, which keeps its select off the cursor
  // adders.
  assign grant_direct = grant_valid_i && !qry_grant_valid_i && !cur_valid_q && !grant_head_valid;
  assign grant_next.grant = grant_head_valid ? grant_head.grant : grant_i;
  assign grant_next.query = grant_head_valid && grant_head.query;

  // A local grant can take the queue input from a grant that is waiting, so
  // the input is checked at each source's own port instead of in the queue.
  mo_fifo #(
      .data_t          (rtt_grant_t),
      .Depth           (Cfg.NumGrants),
      .CheckInputStable(1'b0)
  ) u_grants (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_in_valid && !grant_direct),
      .in_ready_o (grant_in_ready),
      .in_data_i  (grant_in),
      .out_valid_o(grant_head_valid),
      .out_ready_i(grant_pop),
      .out_data_o (grant_head),
      .count_o    (grant_count)
  );

  // GRANT CURSOR
  // The cursor holds the open segment and the sums of the one after it. A load
  // writes them to load_* and a step to step_*, and a registered flag picks the
  // pair in use. Each sum is an 18-bit add with its upper carry held apart. The
  // step adds one segment to both pairs and compares both, and copies of the
  // flag pick the results, so the flag never waits ahead of an adder.
  lun_t                        cur_lun_q;
  seg_len_t                    cur_seg_q;  // segment size, kept for the whole grant
  seg_len_t                    cur_len_q;  // length of the segment that opens next
  logic     [ReqSlotWidth-1:0] cur_slots_q;  // slots of its first request
  len_t                        cur_off_q;
  len_t                        cur_rem_q;
  logic                        cur_loaded_q;  // no segment opened since the load
  logic                        cur_loaded_off_q;  // copy for the next offset
  logic                        cur_loaded_off_step_q;  // copy for the offset step
  logic                        cur_loaded_rem_q;  // copy for the next remainder
  logic                        cur_loaded_rem_step_q;  // copy for the remainder step
  logic                        head_ready_q;  // the prepared sums belong to the head
  part_t                       load_off_next_q;
  part_t                       load_rem_next_q;
  logic                        load_more_q;
  part_t                       step_off_next_q;
  part_t                       step_rem_next_q;
  logic                        step_more_q;
  len_t                        cur_off_next;  // cur_off_q plus one segment
  len_t                        cur_rem_next;  // cur_rem_q less one segment
  logic                        cur_more;  // more than one segment left
  logic                        load_more;
  seg_len_t                    load_len;
  logic     [ReqSlotWidth-1:0] load_slots;
  step_t                       step_seg;
  part_t                       step_off_part;
  part_t                       step_rem_part;
  logic                        step_rem_more;
  seg_len_t                    step_len;
  logic     [ReqSlotWidth-1:0] step_slots;
  logic     [ReqSlotWidth-1:0] step_seg_slots;
  logic     [ReqSlotWidth-1:0] step_rem_slots;
  logic                        cur_stop_q;  // stop of cur_tag_q
  logic                        cur_finish;
  logic                        cur_free;
  logic                        cur_load;
  logic                        open_fire;

  assign cur_off_next = cur_loaded_off_q ? sum_of(load_off_next_q) : sum_of(step_off_next_q);
  assign cur_rem_next = cur_loaded_rem_q ? rem_of(load_rem_next_q) : rem_of(step_rem_next_q);
  assign cur_more     = cur_loaded_q ? load_more_q : step_more_q;

  // A grant loads only into an idle cursor, a cycle after the previous grant
  // opened its last segment. The load and the queue pop then never wait on
  // the segment open, which comes late from the request port.
  assign cur_finish    = open_fire && (empty_open || !cur_more);
  assign cur_free      = !cur_valid_q;
  assign cur_load      = cur_free && ((grant_head_valid && head_ready_q) || grant_direct);
  assign grant_pop     = cur_free && head_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (cur_load) begin
      cur_valid_q <= 1'b1;
    end else if (cur_finish) begin
      cur_valid_q <= 1'b0;
    end
  end

  // STOP LOOKUP
  // The stop flag of the current grant is looked up a cycle ahead, from the
  // next state of the stop vector, for the queue head, a direct grant and the
  // grant kept, and the load only picks a result. The two tag marks are
  // compared with the tag instead of being decoded into the vector first.
  logic [NumTags-1:0] stop_base;
  logic               stop_head;
  logic               stop_direct;
  logic               stop_kept;
  logic               stop_mark;  // the open discards the current grant

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // A mark matches the looked-up entry as the fail vector does, by the whole tag.
  function automatic logic stop_of(input logic [NumTags-1:0] vector, input logic mark_a,
                                   input tag_t tag_a, input logic mark_b, input tag_t tag_b,
                                   input tag_idx_t idx);
    return vector[idx] || (mark_a && (tag_a == tag_t'(idx))) || (mark_b && (tag_b == tag_t'(idx)));
  endfunction

  assign stop_base = answered_i | aborting_i | failed_q;
  assign stop_mark = empty_open && !cur_query_q;
  assign stop_head = stop_of(
      stop_base,
      fail_valid,
      fail_tag,
      stop_mark,
      cur_tag_mark_q,
      grant_head.grant.tag[TagIdxWidth-1:0]
  );
  assign stop_direct = stop_of(
      stop_base, fail_valid, fail_tag, stop_mark, cur_tag_mark_q, grant_i.tag[TagIdxWidth-1:0]
  );
  assign stop_kept = stop_of(
      stop_base, fail_valid, fail_tag, stop_mark, cur_tag_mark_q, cur_tag_stop_q[TagIdxWidth-1:0]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_stop_q <= 1'b0;
    end else if (cur_valid_q) begin
      cur_stop_q <= stop_kept;
    end else if (cur_load) begin
      cur_stop_q <= grant_head_valid ? stop_head : stop_direct;
    end
  end

  // HEAD PREPARATION
  // The sums of the queue head are registered a cycle before it can load, so
  // only a direct grant has arithmetic in the load cycle. A new head waits one
  // cycle, which a grant queued behind a busy cursor never sees.
  seg_len_t                    head_seg;
  seg_len_t                    head_seg_q;
  seg_len_t                    head_len_q;
  logic     [ReqSlotWidth-1:0] head_slots_q;
  part_t                       head_off_one_q;
  part_t                       head_rem_one_q;
  logic                        head_more_q;

  // A Query write is one segment whatever DOUT_SEG has become since its check.
  assign head_seg = grant_head.query ? QuerySegBytes : max_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q <= 1'b0;
    end else begin
      head_ready_q <= grant_head_valid && !grant_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    head_seg_q <= head_seg;
    head_more_q <= len_above(grant_head.grant.count, step_t'(head_seg));
    head_len_q <= len_above(
        grant_head.grant.count, step_t'(head_seg)
    ) ? head_seg : grant_head.grant.count[DoutSegWidth-1:0];
    head_slots_q <= len_above(
        grant_head.grant.count, step_t'(head_seg)
    ) ? first_slots(
        head_seg
    ) : first_slots(
        grant_head.grant.count[DoutSegWidth-1:0]
    );
    head_off_one_q <= part_add(grant_head.grant.offset, step_t'(head_seg));
    head_rem_one_q <= part_sub(grant_head.grant.count, step_t'(head_seg));
  end

  // LOAD SUMS
  // A direct grant is never a Query write. Slot counts of both length
  // outcomes are formed before the compare picks one.
  step_t                       direct_step;
  logic                        direct_more;
  seg_len_t                    direct_len;
  logic     [ReqSlotWidth-1:0] direct_seg_slots;
  logic     [ReqSlotWidth-1:0] direct_count_slots;
  logic     [ReqSlotWidth-1:0] direct_slots;
  seg_len_t                    load_seg;
  part_t                       load_off_one;
  part_t                       load_rem_one;

  assign direct_step = step_t'(max_seg_q);
  assign direct_more = len_above(grant_i.count, direct_step);
  assign direct_len = direct_more ? max_seg_q : grant_i.count[DoutSegWidth-1:0];
  assign direct_seg_slots = first_slots(max_seg_q);
  assign direct_count_slots = first_slots(grant_i.count[DoutSegWidth-1:0]);
  assign direct_slots = direct_more ? direct_seg_slots : direct_count_slots;

  assign load_seg = grant_head_valid ? head_seg_q : max_seg_q;
  assign load_len = grant_head_valid ? head_len_q : direct_len;
  assign load_slots = grant_head_valid ? head_slots_q : direct_slots;
  assign load_more = grant_head_valid ? head_more_q : direct_more;
  assign load_off_one = grant_head_valid ? head_off_one_q : part_add(grant_i.offset, direct_step);
  assign load_rem_one = grant_head_valid ? head_rem_one_q : part_sub(grant_i.count, direct_step);

  // STEP SUMS
  assign step_seg = step_t'(cur_seg_q);
  assign step_off_part = cur_loaded_off_step_q ? part_add(sum_of(load_off_next_q), step_seg)
                                               : part_add(sum_of(step_off_next_q), step_seg);
  assign step_rem_part = cur_loaded_rem_step_q ? part_sub(rem_of(load_rem_next_q), step_seg)
                                               : part_sub(rem_of(step_rem_next_q), step_seg);
  assign step_rem_more = cur_loaded_q ? rem_above(load_rem_next_q, step_seg)
                                      : rem_above(step_rem_next_q, step_seg);
  assign step_len = step_rem_more ? cur_seg_q : cur_rem_next[DoutSegWidth-1:0];
  assign step_seg_slots = first_slots(cur_seg_q);
  assign step_rem_slots = cur_loaded_q ? first_slots(load_rem_next_q.low[DoutSegWidth-1:0])
                                       : first_slots(step_rem_next_q.low[DoutSegWidth-1:0]);
  assign step_slots = step_rem_more ? step_seg_slots : step_rem_slots;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_loaded_q <= 1'b0;
      cur_loaded_off_q <= 1'b0;
      cur_loaded_off_step_q <= 1'b0;
      cur_loaded_rem_q <= 1'b0;
      cur_loaded_rem_step_q <= 1'b0;
    end else if (cur_load || open_fire) begin
      cur_loaded_q <= !cur_valid_q;
      cur_loaded_off_q <= !cur_valid_q;
      cur_loaded_off_step_q <= !cur_valid_q;
      cur_loaded_rem_q <= !cur_valid_q;
      cur_loaded_rem_step_q <= !cur_valid_q;
    end
  end

  // A load only meets an idle cursor and a step a busy one, so the cursor
  // state picks the new values and the late load and open only enable.
  always_ff @(posedge clk_i) begin
    if (cur_load) begin
      cur_tag_q       <= grant_next.grant.tag;
      cur_tag_mark_q  <= grant_next.grant.tag;
      cur_tag_stop_q  <= grant_next.grant.tag;
      cur_lun_q       <= grant_next.grant.lun;
      cur_query_q     <= grant_next.query;
      cur_seg_q       <= load_seg;
      load_off_next_q <= load_off_one;
      load_rem_next_q <= load_rem_one;
      load_more_q     <= load_more;
    end

    if (cur_load || open_fire) begin
      cur_off_q   <= cur_valid_q ? cur_off_next : grant_next.grant.offset;
      cur_rem_q   <= cur_valid_q ? cur_rem_next : grant_next.grant.count;
      cur_len_q   <= cur_valid_q ? step_len : load_len;
      cur_slots_q <= cur_valid_q ? step_slots : load_slots;
    end

    if (open_fire) begin
      step_off_next_q <= step_off_part;
      step_rem_next_q <= step_rem_part;
      step_more_q     <= step_rem_more;
    end
  end

  // SEGMENT AND REQUEST ISSUE
  localparam int unsigned ReqCountWidth = LenWidth - ReqShift;

  logic                             seg_active_q;
  logic                             seg_active_pick_q;  // copy that steers the request fields
  seg_len_t                         seg_rem_q;
  seg_len_t                         seg_rem_next;
  logic         [ ReqSlotWidth-1:0] seg_slots_q;  // slots of the next request
  len_t                             seg_off_q;
  tag_t                             seg_tag_q;
  seg_id_t                          seg_sid_q;
  seg_id_t                          seg_id_q;
  logic         [   SpaceWidth-1:0] space_q;
  logic         [   SpaceWidth-1:0] release_slots;
  // Both space outcomes are kept as nets. Synthesis otherwise folds the issue
  // select into the subtrahend, and the late issue then waits on the adder.
  (* keep *)
  logic         [   SpaceWidth-1:0] space_kept;
  (* keep *)
  logic         [   SpaceWidth-1:0] space_taken;
  logic                             at_boundary;
  seg_len_t                         new_len;
  seg_len_t                         req_rem;
  len_t                             req_off;
  logic                             req_big;
  logic         [  ReqLenWidth-1:0] req_len;
  logic         [ ReqSlotWidth-1:0] req_slots;
  logic                             req_last;
  logic                             out_free;
  logic                             can_issue;
  logic                             space_open;
  logic                             space_next;
  logic         [ReqCountWidth-1:0] req_page;
  logic         [ReqCountWidth-1:0] seg_page_next;
  logic         [ReqCountWidth-1:0] cur_page_next;
  logic                             issue;
  logic                             seg_open;
  logic                             seg_push_ready;
  seg_rec_t                         seg_push;
  logic                             req_push_ready;
  req_rec_t                         req_push;
  logic                             dout_rd_valid_q;
  dout_rd_req_t                     dout_rd_q;
  dout_rd_req_t                     rd_req;
  logic                             skid_valid_q;
  dout_rd_req_t                     skid_q;
  logic                             out_load;

  assign at_boundary = cur_valid_q && !seg_active_q;
  assign new_len = cur_len_q;

  // The first request of a segment leaves in the cycle the segment opens.
  assign req_rem = seg_active_pick_q ? seg_rem_q : new_len;
  assign req_off = seg_active_pick_q ? seg_off_q : cur_off_q;
  assign req_big = |req_rem[DoutSegWidth-1:ReqShift];
  assign req_len = req_big ? ReqLenWidth'(ReqBytes) : ReqLenWidth'(req_rem[ReqShift-1:0]);
  // Slot counts are registered with the lengths, so the space check and the
  // space update start from flip-flops.
  assign req_slots = seg_active_pick_q ? seg_slots_q : cur_slots_q;
  assign req_last = !req_big || (req_rem == seg_len_t'(ReqBytes));
  assign seg_rem_next = {req_rem[DoutSegWidth-1:ReqShift] - 1'b1, req_rem[ReqShift-1:0]};
  assign seg_page_next = seg_off_q[LenWidth-1:ReqShift] + ReqCountWidth'(1);
  assign cur_page_next = cur_off_q[LenWidth-1:ReqShift] + ReqCountWidth'(1);
  assign req_page = seg_active_pick_q ? seg_page_next : cur_page_next;

  assign space_kept = space_q + release_slots;
  assign space_taken = space_kept - SpaceWidth'(req_slots);

  // Both space checks are made before the segment state picks one.
  assign space_open = space_q >= SpaceWidth'(cur_slots_q);
  assign space_next = space_q >= SpaceWidth'(seg_slots_q);
  assign out_free = !skid_valid_q;
  assign can_issue = out_free && req_push_ready && (seg_active_q ? space_next : space_open);
  assign seg_open = at_boundary && !cur_stop_q && seg_push_ready && can_issue;
  assign issue = seg_open || (seg_active_q && can_issue);
  assign empty_open = at_boundary && cur_stop_q && seg_push_ready;
  assign open_fire = seg_open || empty_open;

  always_comb begin
    seg_push.empty = empty_open;
    seg_push.grant_last = empty_open || !cur_more;
    seg_push.query = cur_query_q;
    seg_push.seg_id = seg_id_q;
    seg_push.tag = cur_tag_q;
    seg_push.lun = cur_lun_q;
    seg_push.offset = cur_off_q;
    seg_push.length = new_len;
  end

  always_comb begin
    req_push.seg_id = seg_active_pick_q ? seg_sid_q : seg_id_q;
    req_push.tag = seg_active_pick_q ? seg_tag_q : cur_tag_q;
    req_push.seg_end = req_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_active_q <= 1'b0;
      seg_active_pick_q <= 1'b0;
      seg_id_q <= '0;
      space_q <= SpaceWidth'(UsableSlots);
    end else begin
      if (issue) begin
        seg_active_q <= !req_last;
        seg_active_pick_q <= !req_last;
      end
      if (open_fire) begin
        seg_id_q <= seg_id_q + 1'b1;
      end
      space_q <= issue ? space_taken : space_kept;
    end
  end

  // Every request but the last of a segment is 512 bytes long, so the next
  // offset is an increment above bit 9 and the remainder a decrement.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      seg_rem_q <= seg_rem_next;
      seg_slots_q <= first_slots(seg_rem_next);
      seg_off_q <= {req_page, req_off[ReqShift-1:0]};
    end
    if (seg_open) begin
      seg_tag_q <= cur_tag_q;
      seg_sid_q <= seg_id_q;
    end
  end

  // REQUEST OUTPUT
  // A skid register behind the output lets the issue start from flip-flops
  // instead of waiting on the DMA ready. A request issued while the output is
  // held waits there, and no request issues while it is full.
  assign out_load = !dout_rd_valid_q || dout_rd_ready_i;

  always_comb begin
    rd_req.tag = req_push.tag;
    rd_req.offset = req_off;
    rd_req.length = len_t'(req_len);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_rd_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        dout_rd_valid_q <= skid_valid_q || issue;
      end
      skid_valid_q <= !out_load && (skid_valid_q || issue);
    end
  end

  // Both data registers load without the issue, which leaves the valid flags
  // as the only state that waits on it.
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      dout_rd_q <= skid_valid_q ? skid_q : rd_req;
    end
    if (!skid_valid_q) begin
      skid_q <= rd_req;
    end
  end

  assign dout_rd_valid_o = dout_rd_valid_q;
  assign dout_rd_o = dout_rd_q;

  // DATA OUT BUFFER
  logic read_lost;
  tag_t read_lost_tag;

  mo_rtt_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seg_valid_i       (open_fire),
      .seg_ready_o       (seg_push_ready),
      .seg_i             (seg_push),
      .req_valid_i       (issue),
      .req_ready_o       (req_push_ready),
      .req_i             (req_push),
      .ended_next_i      (ended_next),
      .failed_next_i     (failed_next),
      .release_o         (release_slots),
      .dout_data_valid_i (dout_data_valid_i),
      .dout_data_i       (dout_data_i),
      .dout_seg_valid_o  (dout_seg_valid_o),
      .dout_seg_ready_i  (dout_seg_ready_i),
      .dout_seg_o        (dout_seg_o),
      .dout_beat_valid_o (dout_beat_valid_o),
      .dout_beat_ready_i (dout_beat_ready_i),
      .dout_beat_o       (dout_beat_o),
      .grant_done_valid_o(grant_done_valid_o),
      .grant_done_tag_o  (grant_done_tag_o),
      .lost_valid_o      (read_lost),
      .lost_tag_o        (read_lost_tag),
      .fail_valid_o      (fail_valid),
      .fail_tag_o        (fail_tag),
      .tag_err_valid_o   (tag_err_valid_o),
      .tag_err_o         (tag_err_o),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o)
  );

  // DISCARDED GRANTS
  // The opener drops the rest of a grant at a boundary, and the reader drops
  // segments it had fetched. Either one is lost traffic when the tag has ended,
  // which the reader checks itself, and a second event in the same cycle waits
  // one cycle.
  logic open_lost;
  logic lost_wait_q;
  tag_t lost_wait_tag_q;
  logic lost_valid_q;
  tag_t lost_tag_q;

  // A discarded Query write is reported by the transmit builder as a dropped command.
  assign open_lost = empty_open && !cur_query_q && ended_q[cur_tag_q[TagIdxWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_q <= 1'b0;
      lost_wait_q  <= 1'b0;
    end else begin
      lost_valid_q <= open_lost || read_lost || lost_wait_q;
      lost_wait_q  <= (open_lost && read_lost) || (lost_wait_q && (open_lost || read_lost));
    end
  end

  always_ff @(posedge clk_i) begin
    if (lost_wait_q) begin
      lost_tag_q <= lost_wait_tag_q;
    end else if (open_lost) begin
      lost_tag_q <= cur_tag_q;
    end else if (read_lost) begin
      lost_tag_q <= read_lost_tag;
    end
    if (open_lost && read_lost) begin
      lost_wait_tag_q <= read_lost_tag;
    end else if (lost_wait_q && open_lost) begin
      lost_wait_tag_q <= cur_tag_q;
    end else if (lost_wait_q && read_lost) begin
      lost_wait_tag_q <= read_lost_tag;
    end
  end

  assign grant_lost_valid_o = lost_valid_q;
  assign grant_lost_tag_o   = lost_tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); grant_nonzero_a :
  assert property (grant_valid_i |-> grant_i.count != '0);
  space_range_a :
  assert property (space_q <= SpaceWidth'(UsableSlots));
  dout_rd_stable_a :
  assert property (dout_rd_valid_o && !dout_rd_ready_i |=> dout_rd_valid_o && $stable(dout_rd_o));
  dout_rd_length_a :
  assert property (dout_rd_valid_o |-> dout_rd_o.length != '0 && dout_rd_o.length <= ReqBytes);
  seg_fits_a :
  assert property (seg_open |-> new_len != '0 && new_len <= cur_seg_q);
  skid_behind_output_a :
  assert property (skid_valid_q |-> dout_rd_valid_q);
  issue_room_a :
  assert property (issue |-> req_push_ready && out_free);
  cursor_ahead_a :
  assert property (cur_valid_q |-> cur_off_next == cur_off_q + len_t'(cur_seg_q)
                   && cur_rem_next == cur_rem_q - len_t'(cur_seg_q)
                   && cur_more == (cur_rem_q > len_t'(cur_seg_q))
                   && cur_len_q == (cur_more ? cur_seg_q : cur_rem_q[DoutSegWidth-1:0]));
  request_slots_a :
  assert property (cur_valid_q || seg_active_q |-> req_slots == first_slots(req_rem));
  request_step_a :
  assert property (issue && !req_last |-> req_len == ReqLenWidth'(ReqBytes));
  direct_no_push_a :
  assert property (grant_direct |-> grant_in_ready);
  query_one_segment_a :
  assert property (cur_valid_q && cur_query_q |-> !cur_more);
  grant_stable_a :
  assert property (grant_valid_i && !grant_ready_o |=> grant_valid_i && $stable(grant_i));
  query_grant_stable_a :
  assert property (qry_grant_valid_i && !qry_grant_ready_o |=> qry_grant_valid_i && $stable(
      qry_grant_i
  ));
  stop_lookup_a :
  assert property (cur_valid_q |-> cur_stop_q == stop[cur_tag_q[TagIdxWidth-1:0]]);
  tag_copies_a :
  assert property (cur_valid_q |-> cur_tag_mark_q == cur_tag_q && cur_tag_stop_q == cur_tag_q);
  head_ready_valid_a :
  assert property (head_ready_q |-> grant_head_valid);
  head_prepared_a :
  assert property (head_ready_q && $stable(
      max_seg_q
  ) |-> head_seg_q == head_seg && sum_of(
      head_off_one_q
  ) == grant_head.grant.offset + len_t'(head_seg) && rem_of(
      head_rem_one_q
  ) == grant_head.grant.count - len_t'(head_seg) &&
      head_more_q == (grant_head.grant.count > len_t'(head_seg)));
  loaded_copies_a :
  assert property (cur_loaded_off_q == cur_loaded_q && cur_loaded_off_step_q == cur_loaded_q
                   && cur_loaded_rem_q == cur_loaded_q && cur_loaded_rem_step_q == cur_loaded_q);
  active_copy_a :
  assert property (seg_active_pick_q == seg_active_q);
  lost_no_pile_a :
  assert property (!(lost_wait_q && open_lost && read_lost));
`endif

endmodule
