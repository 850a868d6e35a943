// Completion writer: answer records, pending lists per queue, entry writes and interrupts.
module mo_cpl
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the task management CQ and the CQ number of a submission queue matter here.
    // verilator lint_off UNUSEDSIGNAL
    input  glb_cfg_t                        glb_cfg_i,
    input  sq_cfg_t     [Cfg.NumQueues-1:0] sq_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cq_cfg_t     [Cfg.NumQueues-1:0] cq_cfg_i,
    input  qptr_t       [Cfg.NumQueues-1:0] cq_head_i,
    input  logic        [Cfg.NumQueues-1:0] cq_head_wr_i,
    input  qptr_t       [Cfg.NumQueues-1:0] sq_head_i,
    input  logic                            answer_valid_i,
    input  answer_t                         answer_i,
    input  logic                            retire_valid_i,
    output logic                            retire_ready_o,
    input  retire_t                         retire_i,
    input  logic                            tm_cpl_valid_i,
    output logic                            tm_cpl_ready_o,
    input  tm_cpl_t                         tm_cpl_i,
    input  logic                            event_irq_i,
    output logic                            cpl_wr_valid_o,
    input  logic                            cpl_wr_ready_i,
    output cpl_wr_req_t                     cpl_wr_o,
    input  logic                            cpl_ack_valid_i,
    input  logic                            cpl_ack_err_i,
    output logic                            free_valid_o,
    output tag_t                            free_tag_o,
    output qptr_t       [Cfg.NumQueues-1:0] cq_tail_o,
    output logic        [Cfg.NumQueues-1:0] irq_o,
    output logic                            idle_o,
    output logic                            err_valid_o,
    output err_ev_t                         err_o
);

  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned QueueIdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned FlightDepth = 8;  // entry writes from pop to acknowledgement
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned FlightCountWidth = $clog2(FlightDepth + 1);
  localparam int unsigned AddrSplit = 16;  // low part of the entry address add
  localparam logic [7:0] FlagsKept = 8'h0C;  // overflow and underflow
  localparam tag_t CqTagOffset = 8'h20;  // log tag field of an error naming a CQ

  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  typedef struct packed {
    logic [5:0] upiu_type;
    logic [7:0] status;
    logic [7:0] response;
    logic [7:0] flags;
    len_t       residual;
  } record_t;

  typedef struct packed {
    qid_t      sq_id;
    cmd_id_t   cmd_id;
    ans_src_e  source;
    err_code_e error;
  } pick_info_t;

  typedef struct packed {
    logic       tm;     // task management entry, no tag to free
    tag_t       tag;
    queue_idx_t cq;
    logic       epoch;
  } flight_t;

  // ANSWER RECORDS
  logic    ans_valid_q;
  answer_t ans_q;
  record_t record_wr;
  record_t record_rd;
  logic    pop_fire;
  tag_idx_t pop_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ans_valid_q <= 1'b0;
    end else begin
      ans_valid_q <= answer_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_valid_i) begin
      ans_q <= answer_i;
    end
  end

  assign record_wr = '{
          upiu_type: ans_q.upiu_type,
          status: ans_q.status,
          response: ans_q.response,
          flags: ans_q.flags,
          residual: ans_q.residual
      };

  mo_ram_2p #(
      .Width($bits(record_t)),
      .Depth(NumTags)
  ) u_record (
      .clk_i    (clk_i),
      .rd_req_i (pop_fire),
      .rd_addr_i(pop_tag),
      .rd_data_o(record_rd),
      .wr_req_i (ans_valid_q),
      .wr_addr_i(tag_idx_t'(ans_q.tag)),
      .wr_data_i(record_wr)
  );

  // RETIRE PICKS
  logic       ready_q;
  logic       pick_valid_q;
  retire_t    pick_q;
  pick_info_t info_wr;
  pick_info_t info_rd;
  logic       link_valid_q;
  queue_idx_t link_queue_q;
  tag_idx_t   link_tag_q;

  assign retire_ready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      pick_valid_q <= 1'b0;
      link_valid_q <= 1'b0;
    end else begin
      ready_q      <= 1'b1;
      pick_valid_q <= retire_valid_i && ready_q;
      link_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_valid_i && ready_q) begin
      pick_q <= retire_i;
    end
    if (pick_valid_q) begin
      link_queue_q <= queue_idx_t'(sq_cfg_i[queue_idx_t'(pick_q.sq_id)].cq_id);
      link_tag_q   <= tag_idx_t'(pick_q.tag);
    end
  end

  assign info_wr = '{
          sq_id: pick_q.sq_id,
          cmd_id: pick_q.cmd_id,
          source: pick_q.source,
          error: pick_q.error
      };

  mo_ram_2p #(
      .Width($bits(pick_info_t)),
      .Depth(NumTags)
  ) u_info (
      .clk_i    (clk_i),
      .rd_req_i (pop_fire),
      .rd_addr_i(pop_tag),
      .rd_data_o(info_rd),
      .wr_req_i (pick_valid_q),
      .wr_addr_i(tag_idx_t'(pick_q.tag)),
      .wr_data_i(info_wr)
  );

  // TASK MANAGEMENT ENTRY
  // One entry waits here for its CQ alone, so a full CQ elsewhere never holds it.
  // The CQ is taken from TM_CQ when the entry arrives.
  logic                       tm_valid_q;
  tm_cpl_t                    tm_q;
  queue_idx_t                 tm_cq_q;
  logic                       tm_take;
  logic                       tm_pop;
  logic                       tm_valid_next;
  queue_idx_t                 tm_cq_next;
  logic       [NumQueues-1:0] tm_waiting;
  logic       [NumQueues-1:0] tm_waiting_next;
  logic                       tm_pick_q;  // the pop in progress takes the task management entry

  assign tm_cpl_ready_o = !tm_valid_q;
  assign tm_take = tm_cpl_valid_i && !tm_valid_q;
  assign tm_valid_next = (tm_valid_q && !tm_pop) || tm_take;
  assign tm_cq_next = tm_take ? queue_idx_t'(glb_cfg_i.tm_cq) : tm_cq_q;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      tm_waiting[q] = tm_valid_q && (tm_cq_q == queue_idx_t'(q));
      tm_waiting_next[q] = tm_valid_next && (tm_cq_next == queue_idx_t'(q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_valid_q <= 1'b0;
      tm_cq_q    <= '0;
    end else begin
      tm_valid_q <= tm_valid_next;
      tm_cq_q    <= tm_cq_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tm_take) begin
      tm_q <= tm_cpl_i;
    end
  end

  // PENDING LISTS
  logic       [NumQueues-1:0] nonempty;
  logic       [NumQueues-1:0] nonempty_next;
  logic                       lists_empty;
  logic                       pop_q;
  logic                       pop_list_q;  // copy of pop_q for the pending lists
  queue_idx_t                 sel_q;
  logic       [NumQueues-1:0] sel_hot_q;  // sel_q as one-hot
  logic       [NumQueues-1:0] sel_base_hot_q;  // copy of sel_hot_q for the base select
  logic       [NumQueues-1:0] sel_list_hot_q;  // sel_hot_q unless the pop takes the TM entry
  logic       [NumQueues-1:0] pop_hot;  // a queue's tail moves, for either kind of entry
  logic       [NumQueues-1:0] pop_list_hot;
  logic                       pop_any;

  mo_cpl_list #(
      .NumQueues(NumQueues),
      .NumTags  (NumTags)
  ) u_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_valid_i   (link_valid_q),
      .link_queue_i   (link_queue_q),
      .link_tag_i     (link_tag_q),
      .pop_valid_i    (pop_list_hot),
      .pop_queue_i    (sel_q),
      .pop_tag_o      (pop_tag),
      .nonempty_o     (nonempty),
      .nonempty_next_o(nonempty_next),
      .empty_o        (lists_empty)
  );

  // QUEUE STATE
  qptr_t   [NumQueues-1:0] wr_tail_q;  // next slot to write
  qptr_t   [NumQueues-1:0] wr_after_q;  // the slot after it
  qptr_t   [NumQueues-1:0] posted_tail_q;  // next slot to be acknowledged
  logic    [NumQueues-1:0] phase_q;
  logic    [NumQueues-1:0] epoch_q;
  logic    [NumQueues-1:0] enable_q;
  logic    [NumQueues-1:0] enable_seen_q;
  logic    [NumQueues-1:0] stopped_q;
  logic    [NumQueues-1:0] full_q;
  logic    [NumQueues-1:0] posted_wrap;
  logic    [NumQueues-1:0] eligible_q;  // from the next state of its four terms
  qptr_t   [NumQueues-1:0] wr_after_next;
  qptr_t   [NumQueues-1:0] posted_tail_next;

  logic                    ack_valid_q;
  logic                    ack_err_q;
  flight_t                 ack_q;

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic [QueueSizeWidth-1:0] after_inc;
    logic [QueueSizeWidth-1:0] posted_inc;
    logic                      pop_here;
    logic                      ack_here;
    logic                      full_after_pop;
    logic                      full_after_hold;
    logic                      stopped_next;
    logic                      full_next;

    // The slot after the write tail is kept ready, so full is one compare.
    assign after_inc = {1'b0, wr_after_q[q]} + 1'b1;
    assign wr_after_next[q] = (after_inc == cq_cfg_i[q].size) ? '0 : after_inc[QueuePtrWidth-1:0];

    // Full is compared a cycle ahead against this cycle's head, for both outcomes of
    // the pop, to keep the head compare off the pop path. A queue then stays full for
    // one cycle after its head moves.
    assign full_after_pop = (wr_after_next[q] == cq_head_i[q]);
    assign full_after_hold = (wr_after_q[q] == cq_head_i[q]);

    always_comb begin
      if (!enable_q[q]) begin
        stopped_next = 1'b0;
        full_next    = (cq_head_i[q] == qptr_t'(1));
      end else begin
        stopped_next = stopped_q[q] || (ack_here && ack_err_q);
        full_next    = pop_here ? full_after_pop : full_after_hold;
      end
    end

    assign posted_inc = {1'b0, posted_tail_q[q]} + 1'b1;
    assign posted_wrap[q] = (posted_inc == cq_cfg_i[q].size);
    assign posted_tail_next[q] = posted_wrap[q] ? '0 : posted_inc[QueuePtrWidth-1:0];

    assign pop_here = pop_hot[q];
    assign ack_here = ack_valid_q && (ack_q.cq == queue_idx_t'(q)) && (ack_q.epoch == epoch_q[q]);

    // Disabling a queue starts a new epoch, so acknowledgements of its old
    // writes still free their tags but no longer move its tail.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_tail_q[q]     <= '0;
        wr_after_q[q]    <= qptr_t'(1);
        posted_tail_q[q] <= '0;
        phase_q[q]       <= 1'b1;
        stopped_q[q]     <= 1'b0;
        epoch_q[q]       <= 1'b0;
        enable_seen_q[q] <= 1'b0;
        full_q[q]        <= 1'b0;
        eligible_q[q]    <= 1'b0;
      end else begin
        enable_seen_q[q] <= enable_q[q];
        stopped_q[q] <= stopped_next;
        full_q[q] <= full_next;
        eligible_q[q]    <= cq_cfg_i[q].enable && !stopped_next &&
                            (nonempty_next[q] || tm_waiting_next[q]) && !full_next;
        if (enable_seen_q[q] && !enable_q[q]) begin
          epoch_q[q] <= !epoch_q[q];
        end
        if (!enable_q[q]) begin
          wr_tail_q[q]     <= '0;
          wr_after_q[q]    <= qptr_t'(1);
          posted_tail_q[q] <= '0;
          phase_q[q]       <= 1'b1;
        end else begin
          if (pop_here) begin
            wr_tail_q[q]  <= wr_after_q[q];
            wr_after_q[q] <= wr_after_next[q];
            if (wr_after_q[q] == '0) begin
              phase_q[q] <= !phase_q[q];
            end
          end
          if (ack_here) begin
            posted_tail_q[q] <= posted_tail_next[q];
          end
        end
      end
    end
  end

  // Enables are configuration and are registered here, so the writer starts and
  // stops a queue one cycle after its register changes. The low base bits that
  // enter the entry address add are registered too. A base only changes while
  // its queue is disabled, so the copy is settled before the enable arrives.
  logic [AddrSplit-1:0] base_low_q [NumQueues];
  logic [  AddrSplit:0] entry_low_q[NumQueues];  // low entry address at the write tail, with carry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        enable_q[q] <= cq_cfg_i[q].enable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      base_low_q[q] <= cq_cfg_i[q].base[AddrSplit-1:0];
    end
  end

  // Each queue adds its own entry address low half a cycle behind its tail. Pops
  // are at least two cycles apart, so the sum has caught up by the next pop.
  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      entry_low_q[q] <= {1'b0, base_low_q[q]} + {1'b0, wr_tail_q[q], $clog2(CplEntryBytes)'(0)};
    end
  end

  assign cq_tail_o = posted_tail_q;

  // WRITER ARBITRATION
  // One cycle picks a queue and the next pops its head, so the pick always
  // sees the list, tail and full state left by the previous pop.
  logic                           arb_valid;
  logic       [    NumQueues-1:0] arb_grant;
  queue_idx_t                     arb_idx;
  logic                           issue;
  logic                           flight_ready;
  logic       [OutCountWidth-1:0] out_count;
  logic                           c_valid_q;
  logic                           out_room;

  mo_rr_arb #(
      .NumReq(NumQueues)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible_q),
      .accept_i   (issue),
      .valid_o    (arb_valid),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_idx)
  );

  assign out_room = (32'(out_count) + 32'(c_valid_q)) < OutDepth;
  assign issue    = arb_valid && !pop_q && flight_ready && out_room;
  assign pop_hot = {NumQueues{pop_q}} & sel_hot_q & eligible_q;
  assign pop_any = |pop_hot;
  assign pop_list_hot = {NumQueues{pop_list_q}} & sel_list_hot_q & eligible_q;
  assign pop_fire = pop_any && !tm_pick_q;
  assign tm_pop = pop_any && tm_pick_q;

  // A waiting task management entry goes ahead of the command entries of its CQ.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q          <= 1'b0;
      pop_list_q     <= 1'b0;
      sel_q          <= '0;
      sel_hot_q      <= '0;
      sel_base_hot_q <= '0;
      sel_list_hot_q <= '0;
      tm_pick_q      <= 1'b0;
    end else begin
      pop_q      <= issue;
      pop_list_q <= issue;
      if (issue) begin
        sel_q          <= arb_idx;
        sel_hot_q      <= arb_grant;
        sel_base_hot_q <= arb_grant;
        sel_list_hot_q <= arb_grant & ~tm_waiting;
        tm_pick_q      <= |(tm_waiting & arb_grant);
      end
    end
  end

  // ENTRY BUILD
  logic                                  c_phase_q;
  logic                                  c_tm_q;
  tm_cpl_t                               c_tm_entry_q;
  logic        [          AddrSplit-1:0] c_addr_low_q;
  logic                                  c_carry_q;
  logic        [AddrWidth-AddrSplit-1:0] c_base_high_q;
  logic        [AddrWidth-AddrSplit-1:0] base_next;
  logic        [AddrWidth-AddrSplit-1:0] sel_base_high;
  logic        [            AddrSplit:0] sel_entry_low;
  logic                                  sel_phase;
  cpl_entry_t                            entry;
  cpl_wr_req_t                           out_req;

  // One-hot selects
  always_comb begin
    sel_base_high = '0;
    sel_entry_low = '0;
    sel_phase     = 1'b0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sel_base_high = sel_base_high | (cq_cfg_i[q].base[AddrWidth-1:AddrSplit]
                                       & {(AddrWidth - AddrSplit){sel_base_hot_q[q]}});
      sel_entry_low = sel_entry_low | (entry_low_q[q] & {(AddrSplit + 1) {sel_hot_q[q]}});
      sel_phase = sel_phase | (phase_q[q] && sel_hot_q[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= pop_any;
    end
  end

  // The upper address half takes the carry of the lower add one cycle later. The
  // entry is only used in the cycle after a pop, so these registers load in every
  // cycle and pop_q drives no enables.
  always_ff @(posedge clk_i) begin
    c_tm_q        <= tm_pick_q;
    c_tm_entry_q  <= tm_q;
    c_phase_q     <= sel_phase;
    c_addr_low_q  <= sel_entry_low[AddrSplit-1:0];
    c_carry_q     <= sel_entry_low[AddrSplit];
    c_base_high_q <= sel_base_high;
  end

  // A task management entry keeps the slot in the head field, the function in the
  // status byte and the outcome's response in the response byte.
  always_comb begin
    entry         = '0;
    entry.cmd_id  = info_rd.cmd_id;
    entry.sq_id   = info_rd.sq_id;
    entry.phase   = c_phase_q;
    entry.kind    = CplCommand;
    entry.sq_head = sq_head_i[queue_idx_t'(info_rd.sq_id)];
    entry.error   = info_rd.error;
    if (c_tm_q) begin
      entry.cmd_id   = c_tm_entry_q.cmd_id;
      entry.sq_id    = c_tm_entry_q.sq_id;
      entry.kind     = CplTaskMgmt;
      entry.sq_head  = qptr_t'(c_tm_entry_q.slot);
      entry.error    = ErrNone;
      entry.status   = c_tm_entry_q.func;
      entry.response = c_tm_entry_q.response;
    end else begin
      case (info_rd.source)
        AnsDevice: begin
          if (record_rd.upiu_type == UpiuReject) begin
            entry.response = RespRejected;
          end else begin
            entry.status   = record_rd.status;
            entry.response = record_rd.response;
            entry.flags    = record_rd.flags & FlagsKept;
            entry.residual = record_rd.residual;
          end
        end
        AnsAborted: entry.response = RespAborted;
        AnsDeviceLost: entry.response = RespDeviceLost;
        AnsNotSent: entry.response = RespNotSent;
        default: entry.response = RespNotSent;
      endcase
    end
  end

  // The upper half is incremented in two parts, the top one selected by the carry
  // of the other, so no carry runs through all of it.
  localparam int unsigned HighWidth = AddrWidth - AddrSplit;
  localparam int unsigned HighSplit = HighWidth / 2;

  logic [          HighSplit-1:0] high_low_next;
  logic [HighWidth-HighSplit-1:0] high_top_next;
  logic                           high_low_full;

  assign high_low_next = c_base_high_q[HighSplit-1:0] + 1'b1;
  assign high_top_next = c_base_high_q[HighWidth-1:HighSplit] + 1'b1;
  assign high_low_full = &c_base_high_q[HighSplit-1:0];
  assign base_next = {
    high_low_full ? high_top_next : c_base_high_q[HighWidth-1:HighSplit], high_low_next
  };

  assign out_req.addr = {c_carry_q ? base_next : c_base_high_q, c_addr_low_q};
  assign out_req.data = entry;

  // WRITE REQUESTS
  logic out_ready;

  mo_fifo #(
      .data_t    (cpl_wr_req_t),
      .Depth     (OutDepth),
      .RingOutput(1'b1)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (c_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_req),
      .out_valid_o(cpl_wr_valid_o),
      .out_ready_i(cpl_wr_ready_i),
      .out_data_o (cpl_wr_o),
      .count_o    (out_count)
  );

  // WRITES IN FLIGHT
  flight_t                        flight_in;
  flight_t                        flight_out;
  logic                           flight_valid;
  logic    [FlightCountWidth-1:0] flight_count;

  assign flight_in = '{tm: tm_pick_q, tag: tag_t'(pop_tag), cq: sel_q, epoch: epoch_q[sel_q]};

  mo_fifo #(
      .data_t(flight_t),
      .Depth (FlightDepth)
  ) u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pop_any),
      .in_ready_o (flight_ready),
      .in_data_i  (flight_in),
      .out_valid_o(flight_valid),
      .out_ready_i(cpl_ack_valid_i),
      .out_data_o (flight_out),
      .count_o    (flight_count)
  );

  // ACKNOWLEDGEMENTS
  logic    post_valid;
  logic    err_valid_q;
  err_ev_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= cpl_ack_valid_i;
      err_valid_q <= ack_valid_q && ack_err_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_ack_valid_i) begin
      ack_q     <= flight_out;
      ack_err_q <= cpl_ack_err_i;
    end
    if (ack_valid_q) begin
      err_q <= '{code: ErrAxiCpl, tag_valid: 1'b1, tag: ack_q.tag, info: 16'(ack_q.cq)};
      if (ack_q.tm) begin
        err_q.tag_valid <= 1'b0;
        err_q.tag       <= CqTagOffset + tag_t'(ack_q.cq);
      end
    end
  end

  // Only an entry that reached memory counts toward the interrupt.
  assign post_valid   = ack_valid_q && !ack_err_q && (ack_q.epoch == epoch_q[ack_q.cq]);

  assign free_valid_o = ack_valid_q && !ack_q.tm;
  assign free_tag_o   = ack_q.tag;
  assign err_valid_o  = err_valid_q;
  assign err_o        = err_q;

  // INTERRUPTS
  logic [NumQueues-1:0] coal_irq;
  logic [NumQueues-1:0] irq_next;
  logic [NumQueues-1:0] irq_q;

  mo_cpl_coal #(
      .NumQueues(NumQueues)
  ) u_coal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cq_cfg_i    (cq_cfg_i),
      .head_wr_i   (cq_head_wr_i),
      .post_valid_i(post_valid),
      .post_queue_i(ack_q.cq),
      .irq_o       (coal_irq)
  );

  // The cause interrupt has its own mask and ignores IRQ_ENABLE.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      irq_next[q] = coal_irq[q] || (event_irq_i && (glb_cfg_i.tm_cq == qid_t'(q)));
    end
  end

  // Each line leaves from a flip-flop, so that an interrupt controller on another
  // clock never samples a hazard of the TM_CQ compare or the mask terms.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_next;
    end
  end

  assign irq_o = irq_q;

  // IDLE
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= lists_empty && !pick_valid_q && !link_valid_q && !pop_q &&
                (flight_count == '0) && !ack_valid_q && !tm_valid_q;
    end
  end

  assign idle_o = idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  ack_expected_a :
  assert property (cpl_ack_valid_i |-> flight_valid);
  out_never_full_a :
  assert property (c_valid_q |-> out_ready);
  pop_enabled_a :
  assert property (pop_any |-> enable_q[sel_q] && !stopped_q[sel_q]);
  tm_pop_waiting_a :
  assert property (tm_pop |-> tm_waiting[sel_q]);
  list_pop_nonempty_a :
  assert property (pop_fire |-> nonempty[sel_q]);
  tm_stable_a :
  assert property (tm_cpl_valid_i && !tm_cpl_ready_o |=> tm_cpl_valid_i && $stable(tm_cpl_i));
  tm_cq_range_a :
  assert property (tm_valid_q |-> 32'(tm_cq_q) < NumQueues);
  sel_onehot_a :
  assert property (pop_q |-> $onehot(sel_hot_q) && sel_hot_q[sel_q]);
  entry_low_a :
  assert property (pop_any |-> sel_entry_low == {1'b0, base_low_q[sel_q]}
                   + {1'b0, wr_tail_q[sel_q], $clog2(
      CplEntryBytes
  )'(0)});
  sel_copies_a :
  assert property (sel_base_hot_q == sel_hot_q && pop_list_q == pop_q);
  list_sel_a :
  assert property (pop_q |-> sel_list_hot_q == (tm_pick_q ? '0 : sel_hot_q));
  base_next_a :
  assert property (c_valid_q |-> base_next == c_base_high_q + 1'b1);
  flight_never_full_a :
  assert property (pop_any |-> flight_ready);
  retire_stable_a :
  assert property (retire_valid_i && !retire_ready_o |=> retire_valid_i && $stable(retire_i));

  // Interrupts one cycle behind their terms
  irq_registered_a :
  assert property (irq_o == $past(irq_next));

  // Queue numbers in range
  retire_sq_range_a :
  assert property (retire_valid_i |-> 32'(retire_i.sq_id) < NumQueues);
  link_cq_range_a :
  assert property (link_valid_q |-> 32'(link_queue_q) < NumQueues);
  grant_onehot_a :
  assert property (arb_valid |-> arb_grant[arb_idx]);

  for (genvar q = 0; q < NumQueues; q++) begin : gen_checks
    after_tail_a :
    assert property (enable_q[q] |->
                     ({1'b0, wr_after_q[q]} == {1'b0, wr_tail_q[q]} + 1'b1) ||
                     (wr_after_q[q] == '0 && {1'b0, wr_tail_q[q]} + 1'b1 == cq_cfg_i[q].size));
    eligible_a :
    assert property (eligible_q[q] == (enable_q[q] && !stopped_q[q] &&
                                       (nonempty[q] || tm_waiting[q]) && !full_q[q]));
    full_tracks_head_a :
    assert property ($past(rst_ni) |-> full_q[q] == (wr_after_q[q] == $past(cq_head_i[q])));
    tail_range_a :
    assert property ({1'b0, wr_tail_q[q]} < cq_cfg_i[q].size &&
                     {1'b0, posted_tail_q[q]} < cq_cfg_i[q].size);
  end

  // Each tag sits in a list, the pipeline or the flight queue at most once.
  logic [NumTags-1:0] held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (pick_valid_q) begin
        held_q[tag_idx_t'(pick_q.tag)] <= 1'b1;
      end
      if (ack_valid_q && !ack_q.tm) begin
        held_q[tag_idx_t'(ack_q.tag)] <= 1'b0;
      end
    end
  end
  tag_linked_once_a :
  assert property (pick_valid_q |-> !held_q[tag_idx_t'(pick_q.tag)]);
  free_held_a :
  assert property (ack_valid_q && !ack_q.tm |-> held_q[tag_idx_t'(ack_q.tag)]);
  idle_means_empty_a :
  assert property (idle_q && !pick_valid_q && !ack_valid_q |-> held_q == '0);
`endif

endmodule
