// Recovery unit: per-tag lifecycle flags, task management slots, walk, timer, escalation and retire.
module mo_tm
  import mo_pkg::*;
  import mo_tm_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and slot registers
    // Only enable, the tick and the two timeouts are read here, and the last
    // slot takes no register writes.
    // verilator lint_off UNUSEDSIGNAL
    input  glb_cfg_t                             glb_cfg_i,
    input  tm_slot_req_t    [Cfg.NumTmSlots-1:0] tm_slot_req_i,
    input  logic            [Cfg.NumTmSlots-1:0] tm_doorbell_i,
    // verilator lint_on UNUSEDSIGNAL
    output tm_slot_status_t [Cfg.NumTmSlots-1:0] tm_status_o,

    // Allocation
    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    // Only the tag, its error and the walk fields are kept.
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_t alloc_i,
    // verilator lint_on UNUSEDSIGNAL

    // Transmit builder
    input logic cmd_sent_valid_i,
    input tag_t cmd_sent_tag_i,
    input logic cmd_done_valid_i,
    input tag_t cmd_done_tag_i,
    input logic cmd_done_dropped_i,

    // Answers and tag errors
    input logic                        answer_valid_i,
    // The completion writer keeps the answer record, and only its tag is read here.
    // verilator lint_off UNUSEDSIGNAL
    input answer_t                     answer_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [NumTagErrSrc-1:0] tag_err_valid_i,
    input tag_err_t [NumTagErrSrc-1:0] tag_err_i,
    input logic                        tm_resp_valid_i,
    input tm_resp_t                    tm_resp_i,
    input logic                        grant_lost_valid_i,
    input tag_t                        grant_lost_tag_i,

    // Retire conditions
    input logic [NumTags-1:0] dma_busy_i,
    input logic [NumTags-1:0] grant_held_i,

    // Flag vectors
    output logic [NumTags-1:0] live_o,
    output logic [NumTags-1:0] answered_o,
    output logic [NumTags-1:0] aborting_o,
    output logic [NumTags-1:0] rtt_block_o,
    output logic [NumTags-1:0] cmd_drop_o,

    // Task management requests and entries
    output logic    tm_req_valid_o,
    input  logic    tm_req_ready_i,
    output tm_req_t tm_req_o,
    output logic    cmd_hold_o,
    output logic    tm_cpl_valid_o,
    input  logic    tm_cpl_ready_i,
    output tm_cpl_t tm_cpl_o,
    output logic    fatal_o,
    output logic    idle_o,
    output logic    late_o,
    output logic    err_valid_o,
    output err_ev_t err_o,

    // Retire and free
    output logic    retire_valid_o,
    input  logic    retire_ready_i,
    output retire_t retire_o,
    input  logic    free_valid_i,
    input  tag_t    free_tag_i
);

  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned NumSlots = Cfg.NumTmSlots;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [NumSlots-1:0] slot_mask_t;

  // LIFECYCLE FLAGS
  logic         [ NumTags-1:0] live_q;
  logic         [ NumTags-1:0] sent_q;
  logic         [ NumTags-1:0] answered_q;
  logic         [ NumTags-1:0] retiring_q;
  logic         [ NumTags-1:0] cmd_pending_q;
  logic         [ NumTags-1:0] expired_q;
  logic         [ NumTags-1:0] lost_q;
  slot_mask_t                  scope_q        [ NumTags];
  ans_src_e                    source_q       [ NumTags];
  err_code_e                   error_q        [ NumTags];
  err_code_e                   error_next     [ NumTags];

  // Walk fields
  lun_t                        lun_q          [ NumTags];
  desc_kind_e                  kind_q         [ NumTags];
  qid_t                        sq_id_q        [ NumTags];
  cmd_id_t                     cmd_id_q       [ NumTags];

  logic         [ NumTags-1:0] aborting;
  logic         [ NumTags-1:0] scoped;
  logic         [ NumTags-1:0] restart;
  logic         [ NumTags-1:0] restart_q;
  logic         [ NumTags-1:0] timer_stop;

  // SLOT SIGNALS
  logic         [NumSlots-1:0] doorbell;
  tm_slot_req_t [NumSlots-1:0] slot_req;
  logic         [NumSlots-1:0] slot_idle;
  logic         [NumSlots-1:0] slot_none_free;
  logic         [NumSlots-1:0] walk_join;
  logic         [NumSlots-1:0] in_walk;
  walk_crit_t                  crit           [NumSlots];
  logic         [NumSlots-1:0] lap_done;
  logic         [NumSlots-1:0] req_valid;
  logic         [NumSlots-1:0] req_ready;
  tm_req_t                     req            [NumSlots];
  logic         [NumSlots-1:0] hold;
  logic         [NumSlots-1:0] resp_valid;
  logic         [NumSlots-1:0] slot_late;
  logic         [NumSlots-1:0] cpl_valid;
  logic         [NumSlots-1:0] cpl_ready;
  tm_cpl_t                     cpl            [NumSlots];
  logic         [NumSlots-1:0] result;
  tm_outcome_e                 outcome        [NumSlots];
  logic         [NumSlots-1:0] answer_scope;
  logic         [NumSlots-1:0] fail_scope;
  logic         [NumSlots-1:0] slot_aborts;
  logic         [NumSlots-1:0] slot_timeout;

  // Walk write-back
  logic                        wb_valid;
  tag_t                        wb_tag;
  lun_t                        wb_lun;
  slot_mask_t                  wb_found;
  slot_mask_t                  wb_any;
  slot_mask_t                  wb_sent;

  // Timer, escalation and device lost
  logic                        tick;
  logic         [ NumTags-1:0] expire;
  logic                        expire_valid;
  tag_t                        expire_tag;
  logic                        esc_doorbell;
  logic                        esc_hold;
  tm_slot_req_t                esc_req;
  logic                        esc_own_valid;
  tag_t                        esc_own_tag;
  logic         [ NumTags-1:0] esc_own_hot;
  logic                        esc_busy;
  logic                        esc_lost;
  logic                        own_pending;
  logic                        fatal_q;
  logic                        lose_q;

  // RETIRE
  typedef struct packed {
    qid_t      sq_id;
    cmd_id_t   cmd_id;
    ans_src_e  source;
    err_code_e error;
  } retire_field_t;

  logic          [NumTags-1:0] ready;
  retire_field_t               fields         [NumTags];
  logic          [NumTags-1:0] pick_onehot;
  retire_field_t               pick_fields;
  logic                        pick_valid;
  tag_t                        pick_tag;
  tag_idx_t                    pick_idx;
  logic                        take;
  logic                        pick;
  logic                        retire_valid_q;
  retire_t                     retire_q;
  logic                        alloc_ready_q;

  // Allocation is refused until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ready_q <= 1'b0;
    end else begin
      alloc_ready_q <= 1'b1;
    end
  end

  assign alloc_ready_o = alloc_ready_q;

  // TAG ERROR SOURCES
  // The code checks are made once here rather than in every tag's decode.
  logic [NumTagErrSrc-1:0] err_src_valid;
  logic                    rtt_aborting_valid;

  for (genvar s = 0; s < NumTagErrSrc; s++) begin : gen_err_valid
    assign err_src_valid[s] = tag_err_valid_i[s] && tag_err_i[s].code != ErrNone;
  end

  assign rtt_aborting_valid = tag_err_valid_i[TagErrSrcRx]
      && tag_err_i[TagErrSrcRx].code == ErrRxRttAborting;

  // ERROR INTAKE
  // The descriptor error of an allocation, the tag errors and the timer expiry
  // are written to error_q one cycle late, from registers that hold each tag
  // split into two one-hot halves. This keeps the input tag decodes off the
  // 256 error registers. All of them take the same delay, so the first error
  // of a tag is unchanged, and the retire record reads an error still in
  // intake through the error the tag will hold next.
  localparam int unsigned LowWidth = (TagIdxWidth + 1) / 2;
  localparam int unsigned NumLow = 2 ** LowWidth;
  localparam int unsigned NumHigh = (NumTags + NumLow - 1) / NumLow;

  typedef struct packed {
    logic [NumHigh-1:0] high;
    logic [NumLow-1:0]  low;
  } split_hot_t;

  function automatic split_hot_t split_hot(input tag_idx_t index);
    split_hot_t hot;
    for (int unsigned i = 0; i < NumHigh; i++) begin
      hot.high[i] = (32'(index) / NumLow) == i;
    end
    for (int unsigned i = 0; i < NumLow; i++) begin
      hot.low[i] = (32'(index) % NumLow) == i;
    end
    return hot;
  endfunction

  logic                          alloc_in_valid_q;
  split_hot_t                    alloc_in_hot_q;
  err_code_e                     alloc_in_code_q;
  logic       [NumTagErrSrc-1:0] err_in_valid_q;
  split_hot_t [NumTagErrSrc-1:0] err_in_hot_q;
  err_code_e                     err_in_code_q     [NumTagErrSrc];
  logic                          expire_in_valid_q;
  split_hot_t                    expire_in_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_in_valid_q  <= 1'b0;
      err_in_valid_q    <= '0;
      expire_in_valid_q <= 1'b0;
    end else begin
      alloc_in_valid_q  <= alloc_valid_i;
      err_in_valid_q    <= err_src_valid;
      expire_in_valid_q <= expire_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_in_hot_q  <= split_hot(tag_idx_t'(alloc_i.tag));
    alloc_in_code_q <= alloc_i.error;
    for (int unsigned s = 0; s < NumTagErrSrc; s++) begin
      err_in_hot_q[s]  <= split_hot(tag_idx_t'(tag_err_i[s].tag));
      err_in_code_q[s] <= tag_err_i[s].code;
    end
    expire_in_hot_q <= split_hot(tag_idx_t'(expire_tag));
  end

  // PER-TAG UPDATE
  // Events of several units can name one tag in one cycle, and each flag merges them.
  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    logic                          alloc_hit;
    logic                          free_hit;
    logic                          sent_hit;
    logic                          done_hit;
    logic                          answer_hit;
    logic                          pick_hit;
    logic                          err_hit;
    err_code_e                     err_code;
    logic       [NumTagErrSrc-1:0] err_tag_hit;
    logic       [NumTagErrSrc-1:0] err_first;
    logic                          alloc_err_hit;
    logic                          expire_err_hit;
    logic                          expire_hit;
    logic                          grant_lost_hit;
    logic                          lost_event;
    logic                          lost_late;
    logic                          wb_hit;
    slot_mask_t                    scope_set;
    logic                          tm_answer;
    logic                          tm_fail;
    logic                          lost_now;
    logic                          open;

    assign alloc_hit = alloc_valid_i && (alloc_i.tag == TagWidth'(t));
    assign free_hit = free_valid_i && (free_tag_i == TagWidth'(t));
    assign sent_hit = cmd_sent_valid_i && (cmd_sent_tag_i == TagWidth'(t));
    assign done_hit = cmd_done_valid_i && (cmd_done_tag_i == TagWidth'(t));
    assign answer_hit = answer_valid_i && (answer_i.tag == TagWidth'(t));
    assign pick_hit = pick && pick_onehot[t];
    assign expire_hit = expire[t];
    assign grant_lost_hit = grant_lost_valid_i && (grant_lost_tag_i == TagWidth'(t));
    assign wb_hit = wb_valid && (wb_tag == TagWidth'(t));
    assign open = live_q[t] && !answered_q[t];

    for (genvar s = 0; s < NumTagErrSrc; s++) begin : gen_err_src
      assign err_tag_hit[s] = err_in_valid_q[s] && err_in_hot_q[s].high[t/NumLow]
          && err_in_hot_q[s].low[t%NumLow];
      if (s == 0) begin : gen_first
        assign err_first[s] = err_tag_hit[s];
      end else begin : gen_later
        assign err_first[s] = err_tag_hit[s] && !(|err_tag_hit[s-1:0]);
      end
    end

    // First error source wins when several name this tag together
    assign err_hit = |err_first;
    assign alloc_err_hit = alloc_in_valid_q && alloc_in_hot_q.high[t/NumLow]
        && alloc_in_hot_q.low[t%NumLow];
    assign expire_err_hit = expire_in_valid_q && expire_in_hot_q.high[t/NumLow]
        && expire_in_hot_q.low[t%NumLow];

    always_comb begin
      err_code = ErrNone;
      for (int unsigned s = 0; s < NumTagErrSrc; s++) begin
        if (err_first[s]) begin
          err_code = err_code_e'(err_code | err_in_code_q[s]);
        end
      end
    end

    // Lost traffic
    // The transmit builder and the RTT engine drop only for an aborting or
    // answered tag, but they decide on a flag one or more cycles old. Any drop
    // for an open tag is therefore lost traffic, and one that arrives after the
    // scope was released expires the tag at once.
    assign lost_event = open && ((done_hit && cmd_done_dropped_i) || grant_lost_hit
        || (rtt_aborting_valid && tag_err_i[TagErrSrcRx].tag == TagWidth'(t)));
    assign lost_late = lost_event && !aborting[t];

    // Walk write-back, gated by the tag's flags in this cycle, so a tag
    // answered after its read is never scoped
    assign scope_set = (wb_hit && open && !answer_hit)
        ? (wb_any | (wb_sent & {NumSlots{sent_q[t] || sent_hit}})) : '0;

    // Slot results
    assign tm_answer = |(scope_q[t] & answer_scope);
    assign tm_fail = |(scope_q[t] & fail_scope);
    assign lost_now = lost_q[t] || lost_event;

    assign aborting[t] = |(scope_q[t] & slot_aborts);
    assign scoped[t] = |scope_q[t];
    assign restart[t] = tm_fail && open && !lost_now && !answer_hit && !tm_answer && !lose_q;
    assign timer_stop[t] = !live_q[t] || answered_q[t];

    // Allocation and free never name one tag together, and allocation is
    // checked first to keep its tag decode at the last select of each flag.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[t]        <= 1'b0;
        sent_q[t]        <= 1'b0;
        answered_q[t]    <= 1'b0;
        retiring_q[t]    <= 1'b0;
        cmd_pending_q[t] <= 1'b0;
        expired_q[t]     <= 1'b0;
        lost_q[t]        <= 1'b0;
        scope_q[t]       <= '0;
        source_q[t]      <= AnsDevice;
      end else if (alloc_hit) begin
        live_q[t]        <= 1'b1;
        sent_q[t]        <= 1'b0;
        retiring_q[t]    <= 1'b0;
        expired_q[t]     <= 1'b0;
        lost_q[t]        <= 1'b0;
        scope_q[t]       <= '0;
        cmd_pending_q[t] <= alloc_i.error == ErrNone;
        // A descriptor that failed its checks is answered here and never sent.
        // While the device is lost a good one is answered too, and the transmit
        // builder drops its command.
        if (alloc_i.error != ErrNone) begin
          answered_q[t] <= 1'b1;
          source_q[t]   <= AnsNotSent;
        end else if (fatal_q) begin
          answered_q[t] <= 1'b1;
          source_q[t]   <= AnsDeviceLost;
        end else begin
          answered_q[t] <= 1'b0;
          source_q[t]   <= AnsDevice;
        end
      end else if (free_hit) begin
        live_q[t]        <= 1'b0;
        sent_q[t]        <= 1'b0;
        answered_q[t]    <= 1'b0;
        retiring_q[t]    <= 1'b0;
        cmd_pending_q[t] <= 1'b0;
        expired_q[t]     <= 1'b0;
        lost_q[t]        <= 1'b0;
        scope_q[t]       <= '0;
        source_q[t]      <= AnsDevice;
      end else begin
        if (sent_hit) begin
          sent_q[t] <= 1'b1;
        end
        if (done_hit) begin
          cmd_pending_q[t] <= 1'b0;
        end

        // The first answer wins, and a device answer wins a tie.
        if (open) begin
          if (answer_hit) begin
            answered_q[t] <= 1'b1;
            source_q[t]   <= AnsDevice;
          end else if (tm_answer) begin
            answered_q[t] <= 1'b1;
            source_q[t]   <= AnsAborted;
          end else if (lose_q) begin
            answered_q[t] <= 1'b1;
            source_q[t]   <= AnsDeviceLost;
          end
        end

        if (answered_q[t] || answer_hit || tm_answer || lose_q) begin
          expired_q[t] <= 1'b0;
        end else if (live_q[t] && (expire_hit || (tm_fail && lost_now) || lost_late)) begin
          expired_q[t] <= 1'b1;
        end

        if (live_q[t] && lost_event) begin
          lost_q[t] <= 1'b1;
        end

        scope_q[t] <= (scope_q[t] & ~result) | scope_set;

        if (pick_hit) begin
          retiring_q[t] <= 1'b1;
        end

      end
    end

    // Error intake, a cycle after the events
    always_comb begin
      error_next[t] = error_q[t];
      if (alloc_err_hit) begin
        error_next[t] = alloc_in_code_q;
      end else if (live_q[t] && error_q[t] == ErrNone) begin
        if (err_hit) begin
          error_next[t] = err_code;
        end else if (expire_err_hit) begin
          error_next[t] = ErrCmdTimeout;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_q[t] <= ErrNone;
      end else if (free_hit) begin
        error_q[t] <= ErrNone;
      end else begin
        error_q[t] <= error_next[t];
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_hit) begin
        lun_q[t]    <= alloc_i.lun;
        sq_id_q[t]  <= alloc_i.sq_id;
        cmd_id_q[t] <= alloc_i.cmd_id;
        kind_q[t]   <= alloc_i.kind;
      end
    end

`ifndef SYNTHESIS
    alloc_free_apart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_hit && free_hit));
    free_unscoped_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_hit |-> scope_q[t] == '0);
    expired_open_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) expired_q[t] |-> live_q[t]);
    intake_apart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_err_hit && free_hit));
`endif
  end

  assign live_o = live_q;
  assign answered_o = answered_q;
  assign aborting_o = aborting;
  assign rtt_block_o = aborting | lost_q;
  assign cmd_drop_o = aborting | answered_q;

  // A target answered while it was in the walk pipeline is not found, the
  // same test that keeps it out of the scope.
  logic     wb_open;
  tag_idx_t wb_idx;

  assign wb_idx = tag_idx_t'(wb_tag);
  assign wb_open = live_q[wb_idx] && !answered_q[wb_idx]
      && !(answer_valid_i && answer_i.tag == wb_tag);

  // SLOTS
  // Register writes drive the software slots and escalation drives the last one.
  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    localparam bit IsEsc = s == EscSlot;

    if (IsEsc) begin : gen_esc_req
      assign doorbell[s] = esc_doorbell;
      assign slot_req[s] = esc_req;
    end else begin : gen_sw_req
      assign doorbell[s] = tm_doorbell_i[s];
      assign slot_req[s] = tm_slot_req_i[s];
    end

    assign resp_valid[s] = tm_resp_valid_i && tm_resp_i.slot == SlotWidth'(s);

    mo_tm_slot #(
        .SlotIdx(SlotWidth'(s)),
        .IsEsc  (IsEsc)
    ) u_slot (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .doorbell_i    (doorbell[s]),
        .req_i         (slot_req[s]),
        .status_o      (tm_status_o[s]),
        .idle_o        (slot_idle[s]),
        .none_free_o   (slot_none_free[s]),
        .fatal_i       (fatal_q),
        .lose_i        (lose_q),
        .clear_held_i  (!glb_cfg_i.enable),
        .tick_i        (tick),
        .tm_timeout_i  (glb_cfg_i.tm_timeout),
        .join_o        (walk_join[s]),
        .in_walk_o     (in_walk[s]),
        .crit_o        (crit[s]),
        .own_valid_i   (esc_own_valid),
        .own_tag_i     (esc_own_tag),
        .lap_done_i    (lap_done[s]),
        .found_i       (wb_found[s] && wb_open),
        .found_tag_i   (wb_tag),
        .found_lun_i   (wb_lun),
        .req_valid_o   (req_valid[s]),
        .req_ready_i   (req_ready[s]),
        .req_o         (req[s]),
        .hold_o        (hold[s]),
        .resp_valid_i  (resp_valid[s]),
        .resp_i        (tm_resp_i),
        .late_o        (slot_late[s]),
        .cpl_valid_o   (cpl_valid[s]),
        .cpl_ready_i   (cpl_ready[s]),
        .cpl_o         (cpl[s]),
        .result_o      (result[s]),
        .outcome_o     (outcome[s]),
        .answer_scope_o(answer_scope[s]),
        .fail_scope_o  (fail_scope[s]),
        .aborts_o      (slot_aborts[s]),
        .timeout_o     (slot_timeout[s])
    );
  end

  // Commands are held from any doorbell, accepted or not, and from a ring that
  // may still be cancelled because its tag has ended. A spare cycle of hold is
  // harmless, and the accept and own-tag decodes stay off the command pick.
  slot_mask_t sw_doorbell;

  always_comb begin
    sw_doorbell = tm_doorbell_i;
    sw_doorbell[EscSlot] = 1'b0;
  end

  assign cmd_hold_o = (hold != '0) || (sw_doorbell != '0) || esc_hold;
  assign late_o = |slot_late;
  assign idle_o = &slot_idle && !esc_busy;

  // WALK
  mo_tm_walk #(
      .NumTags (NumTags),
      .NumSlots(NumSlots)
  ) u_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .join_i    (walk_join),
      .in_walk_i (in_walk),
      .crit_i    (crit),
      .lap_done_o(lap_done),
      .live_i    (live_q),
      .answered_i(answered_q),
      .kind_i    (kind_q),
      .lun_i     (lun_q),
      .sq_id_i   (sq_id_q),
      .cmd_id_i  (cmd_id_q),
      .wb_valid_o(wb_valid),
      .wb_tag_o  (wb_tag),
      .wb_lun_o  (wb_lun),
      .wb_found_o(wb_found),
      .wb_any_o  (wb_any),
      .wb_sent_o (wb_sent)
  );

  // REQUEST AND ENTRY OUTPUTS
  // Each output is a register loaded from the lowest-numbered waiting slot. The
  // slot being taken is left out of the next load, because it leaves its
  // waiting state only in the following cycle.
  logic                       req_out_valid_q;
  logic       [SlotWidth-1:0] req_out_slot_q;
  tm_req_t                    req_out_q;
  logic                       req_take;
  logic                       req_load;
  slot_mask_t                 req_cand;
  logic       [SlotWidth-1:0] req_sel;

  logic                       cpl_out_valid_q;
  logic       [SlotWidth-1:0] cpl_out_slot_q;
  tm_cpl_t                    cpl_out_q;
  logic                       cpl_take;
  logic                       cpl_load;
  slot_mask_t                 cpl_cand;
  logic       [SlotWidth-1:0] cpl_sel;

  assign req_take = req_out_valid_q && tm_req_ready_i;
  assign req_cand = req_valid & ~(req_take ? slot_mask_t'(1) << req_out_slot_q : '0);
  assign req_load = (req_cand != '0) && (!req_out_valid_q || req_take);

  assign cpl_take = cpl_out_valid_q && tm_cpl_ready_i;
  assign cpl_cand = cpl_valid & ~(cpl_take ? slot_mask_t'(1) << cpl_out_slot_q : '0);
  assign cpl_load = (cpl_cand != '0) && (!cpl_out_valid_q || cpl_take);

  always_comb begin
    req_sel = '0;
    cpl_sel = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (req_cand[s]) begin
        req_sel = SlotWidth'(s);
      end
      if (cpl_cand[s]) begin
        cpl_sel = SlotWidth'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_out_valid_q <= 1'b0;
      req_out_slot_q  <= '0;
      cpl_out_valid_q <= 1'b0;
      cpl_out_slot_q  <= '0;
    end else begin
      if (req_load) begin
        req_out_valid_q <= 1'b1;
        req_out_slot_q  <= req_sel;
      end else if (req_take) begin
        req_out_valid_q <= 1'b0;
      end
      if (cpl_load) begin
        cpl_out_valid_q <= 1'b1;
        cpl_out_slot_q  <= cpl_sel;
      end else if (cpl_take) begin
        cpl_out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_out_q <= req[req_sel];
    end
    if (cpl_load) begin
      cpl_out_q <= cpl[cpl_sel];
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : gen_grant
    assign req_ready[s] = req_take && req_out_slot_q == SlotWidth'(s);
    assign cpl_ready[s] = cpl_take && cpl_out_slot_q == SlotWidth'(s);
  end

  assign tm_req_valid_o = req_out_valid_q;
  assign tm_req_o = req_out_q;
  assign tm_cpl_valid_o = cpl_out_valid_q;
  assign tm_cpl_o = cpl_out_q;

  // COMMAND TIMER
  // Restarts reach the timer a cycle late to keep the tag error inputs off the
  // sweeper's cancel path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= '0;
    end else begin
      restart_q <= restart;
    end
  end

  mo_tm_timer #(
      .NumTags(NumTags)
  ) u_timer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_cycles_i(glb_cfg_i.tick_cycles),
      .cmd_timeout_i(glb_cfg_i.cmd_timeout),
      .tick_o       (tick),
      .arm_valid_i  (alloc_valid_i && alloc_i.error == ErrNone && !fatal_q),
      .arm_tag_i    (alloc_i.tag),
      .restart_i    (restart_q),
      .stop_i       (timer_stop),
      .expire_o     (expire),
      .expire_tag_o (expire_tag)
  );

  // ESCALATION
  // The ladder steps up only if its tag is still in the last slot's scope and
  // unanswered, read in the result cycle before the scope is released. Both
  // checks of the escalated tag read its one-hot copy, so no 256-way select
  // on the tag number sits in front of the slot doorbell.
  logic [NumTags-1:0] esc_scope;
  logic               own_open;

  for (genvar t = 0; t < NumTags; t++) begin : gen_esc_scope
    assign esc_scope[t] = scope_q[t][EscSlot];
  end

  assign own_pending = |(esc_own_hot & esc_scope & ~answered_q);
  assign own_open = |(esc_own_hot & live_q & ~answered_q);

  mo_tm_esc #(
      .NumTags(NumTags)
  ) u_esc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (expired_q & live_q & ~answered_q),
      .kind_i          (kind_q),
      .lun_i           (lun_q),
      .sq_id_i         (sq_id_q),
      .cmd_id_i        (cmd_id_q),
      .fatal_i         (fatal_q),
      .slot_idle_i     (slot_idle[EscSlot]),
      .slot_none_free_i(slot_none_free[EscSlot]),
      .slot_result_i   (result[EscSlot]),
      .slot_outcome_i  (outcome[EscSlot]),
      .slot_service_i  (tm_status_o[EscSlot].service_resp),
      .own_pending_i   (own_pending),
      .own_open_i      (own_open),
      .doorbell_o      (esc_doorbell),
      .hold_o          (esc_hold),
      .req_o           (esc_req),
      .own_valid_o     (esc_own_valid),
      .own_tag_o       (esc_own_tag),
      .own_hot_o       (esc_own_hot),
      .busy_o          (esc_busy),
      .lost_o          (esc_lost)
  );

  // DEVICE LOST
  // The verdict is applied one cycle after escalation gives it, to every slot
  // and tag at once. Clearing enable ends the fatal state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      lose_q  <= 1'b0;
    end else begin
      lose_q <= esc_lost;
      if (!glb_cfg_i.enable) begin
        fatal_q <= 1'b0;
      end else if (esc_lost) begin
        fatal_q <= 1'b1;
      end
    end
  end

  assign fatal_o = fatal_q;

  // ERROR LOG
  assign expire_valid = |expire;

  // A command expiry goes out in its own cycle. Slot timeouts and the
  // device-lost verdict wait in pending bits, because expiries come at most
  // one per cycle and only for a bounded run.
  slot_mask_t                 timeout_pending_q;
  logic                       lost_pending_q;
  logic                       err_valid_q;
  err_ev_t                    err_q;
  slot_mask_t                 timeout_first;
  logic       [SlotWidth-1:0] timeout_slot;

  assign timeout_first = timeout_pending_q & (~timeout_pending_q + 1'b1);

  always_comb begin
    timeout_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (timeout_first[s]) begin
        timeout_slot = timeout_slot | SlotWidth'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_pending_q <= '0;
      lost_pending_q    <= 1'b0;
      err_valid_q       <= 1'b0;
      err_q             <= '0;
    end else begin
      err_valid_q <= 1'b0;
      if (expire_valid) begin
        err_valid_q <= 1'b1;
        err_q <= '{code: ErrCmdTimeout, tag_valid: 1'b1, tag: expire_tag, info: '0};
        timeout_pending_q <= timeout_pending_q | slot_timeout;
        lost_pending_q <= lost_pending_q || lose_q;
      end else if (lost_pending_q) begin
        err_valid_q <= 1'b1;
        err_q <= '{code: ErrDeviceLost, tag_valid: 1'b0, tag: '0, info: '0};
        timeout_pending_q <= timeout_pending_q | slot_timeout;
        lost_pending_q <= lose_q;
      end else if (timeout_pending_q != '0) begin
        err_valid_q <= 1'b1;
        err_q <= '{code: ErrTmTimeout, tag_valid: 1'b0, tag: TagWidth'(timeout_slot), info: '0};
        timeout_pending_q <= (timeout_pending_q & ~timeout_first) | slot_timeout;
        lost_pending_q <= lose_q;
      end else begin
        timeout_pending_q <= slot_timeout;
        lost_pending_q <= lose_q;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // RETIRE PICKER
  assign ready = live_q & answered_q & ~retiring_q & ~cmd_pending_q & ~dma_busy_i
      & ~grant_held_i & ~scoped;

  for (genvar t = 0; t < NumTags; t++) begin : gen_field
    assign fields[t] = '{
            sq_id: sq_id_q[t],
            cmd_id: cmd_id_q[t],
            source: source_q[t],
            error: error_next[t]
        };
  end

  mo_tm_retire #(
      .NumTags(NumTags),
      .field_t(retire_field_t)
  ) u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready),
      .fields_i     (fields),
      .take_i       (take),
      .pick_valid_o (pick_valid),
      .pick_tag_o   (pick_tag),
      .pick_onehot_o(pick_onehot),
      .pick_fields_o(pick_fields)
  );

  assign take = !retire_valid_q || retire_ready_i;
  assign pick = pick_valid && take;
  assign pick_idx = tag_idx_t'(pick_tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else if (take) begin
      retire_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      retire_q <= '{
          tag: pick_tag,
          sq_id: pick_fields.sq_id,
          cmd_id: pick_fields.cmd_id,
          source: pick_fields.source,
          error: pick_fields.error
      };
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = retire_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); alloc_not_live_a :
  assert property (alloc_valid_i |-> !live_q[tag_idx_t'(alloc_i.tag)]);
  alloc_range_a :
  assert property (alloc_valid_i |-> 32'(alloc_i.tag) < NumTags);
  pick_once_a :
  assert property (pick |-> !retiring_q[pick_idx]);
  pick_ready_a :
  assert property (pick |-> ready[pick_idx]);
  free_retiring_a :
  assert property (free_valid_i |-> retiring_q[tag_idx_t'(free_tag_i)]);
  retire_stable_a :
  assert property (retire_valid_o && !retire_ready_i |=> retire_valid_o && $stable(retire_o));
  retire_flag_a :
  assert property (retire_valid_o |-> retiring_q[tag_idx_t'(retire_o.tag)]);
  tm_req_stable_a :
  assert property (tm_req_valid_o && !tm_req_ready_i |=> tm_req_valid_o && $stable(tm_req_o));
  tm_cpl_stable_a :
  assert property (tm_cpl_valid_o && !tm_cpl_ready_i |=> tm_cpl_valid_o && $stable(tm_cpl_o));
  req_grant_onehot_a :
  assert property ($onehot0(req_ready) && $onehot0(cpl_ready));
  req_granted_valid_a :
  assert property ((req_ready & ~req_valid) == '0 && (cpl_ready & ~cpl_valid) == '0);
  hold_until_sent_a :
  assert property (req_valid != '0 |-> cmd_hold_o);
  hold_on_join_a :
  assert property (walk_join != '0 |-> cmd_hold_o);
  retire_unscoped_a :
  assert property (retire_valid_o |-> !scoped[tag_idx_t'(retire_o.tag)]);
  esc_slot_walk_a :
  assert property (lap_done[EscSlot] |-> esc_busy);
`endif

endmodule
