// One task management slot: request, walk membership, sequence numbers, timeout and result.
module mo_tm_slot
  import mo_pkg::*;
  import mo_tm_pkg::*;
#(
    parameter slot_t SlotIdx = '0,
    parameter bit    IsEsc   = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Request
    input  logic                   doorbell_i,
    input  tm_slot_req_t           req_i,
    output tm_slot_status_t        status_o,
    output logic                   idle_o,
    output logic                   none_free_o,
    input  logic                   fatal_i,
    input  logic                   lose_i,
    input  logic                   clear_held_i,  // enable cleared
    input  logic                   tick_i,
    input  logic            [14:0] tm_timeout_i,

    // Walk
    output logic       join_o,
    output logic       in_walk_o,
    output walk_crit_t crit_o,
    input  logic       own_valid_i,
    input  tag_t       own_tag_i,
    input  logic       lap_done_i,
    input  logic       found_i,
    input  tag_t       found_tag_i,
    input  lun_t       found_lun_i,

    // Request UPIU, answer and entry
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output tm_req_t  req_o,
    output logic     hold_o,
    input  logic     resp_valid_i,
    // The slot number was matched before the answer reaches this slot.
    // verilator lint_off UNUSEDSIGNAL
    input  tm_resp_t resp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic     late_o,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output tm_cpl_t  cpl_o,

    // Result, one cycle after it is decided
    output logic        result_o,
    output tm_outcome_e outcome_o,
    output logic        answer_scope_o,  // success of an aborting function
    output logic        fail_scope_o,    // failure, Reject or timeout of one
    output logic        aborts_o,
    output logic        timeout_o
);

  localparam int unsigned NumSeq = 2 ** TmSeqWidth;

  typedef enum logic [2:0] {
    SlotIdle = 3'd0,
    SlotWalk = 3'd1,
    SlotSend = 3'd2,
    SlotWait = 3'd3,
    SlotPost = 3'd4
  } slot_state_e;

  // Index of the lowest set bit, by a prefix OR and an OR encode
  function automatic tm_seq_t lowest_index(input logic [NumSeq-1:0] bits);
    logic    [NumSeq-1:0] below;
    logic    [NumSeq-1:0] first;
    tm_seq_t              index;
    below = bits << 1;
    for (int unsigned span = 1; span < NumSeq; span = span * 2) begin
      below = below | (below << span);
    end
    first = bits & ~below;
    index = '0;
    for (int unsigned i = 0; i < NumSeq; i++) begin
      if (first[i]) begin
        index = index | TmSeqWidth'(i);
      end
    end
    return index;
  endfunction

  slot_state_e               state_q;
  slot_state_e               state_d;
  tm_slot_req_t              req_q;
  tm_seq_t                   seq_q;
  logic         [NumSeq-1:0] timed_out_q;
  logic                      found_q;
  tag_t                      found_tag_q;
  lun_t                      found_lun_q;
  logic         [      15:0] ticks_q;
  logic                      lose_pending_q;
  tm_outcome_e               outcome_q;
  logic         [       7:0] service_q;
  logic                      result_q;
  logic                      late_q;
  logic                      timeout_q;

  // SEQUENCE NUMBERS
  // The next number is the lowest free one above the current number, else the
  // lowest free one, so no rotate or adder sits on the path. The numbers above
  // the current one are kept in a register a cycle behind it, and the search
  // result is registered too. The current number changes only at an accept,
  // and the slot stays busy for at least two cycles after it, so both are up
  // to date at the next doorbell. A number is only taken by the slot's own
  // timeout, which also keeps the slot busy for two cycles. A number freed by
  // a late answer in the cycle before the doorbell is missed by the search, so
  // it is compared against the search result and taken instead when it comes
  // first after the current number.
  tm_seq_t                   next_seq;
  tm_seq_t                   next_seq_q;
  logic                      none_free_q;
  logic         [NumSeq-1:0] above;
  logic         [NumSeq-1:0] above_q;
  logic         [NumSeq-1:0] free_bits;
  tm_seq_t                   first_above;
  tm_seq_t                   first_any;

  always_comb begin
    for (int unsigned i = 0; i < NumSeq; i++) begin
      above[i] = TmSeqWidth'(i) > seq_q;
    end
  end

  tm_seq_t late_seq_q;
  tm_seq_t late_distance;
  tm_seq_t next_distance;
  logic    late_first;

  assign late_distance = late_seq_q - seq_q - 1'b1;
  assign next_distance = next_seq_q - seq_q - 1'b1;
  assign late_first    = late_q && late_distance < next_distance;

  assign free_bits   = ~timed_out_q;
  assign first_above = lowest_index(free_bits & above_q);
  assign first_any   = lowest_index(free_bits);
  assign next_seq    = ((free_bits & above_q) != '0) ? first_above : first_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q     <= '0;
      next_seq_q  <= '0;
      none_free_q <= 1'b0;
    end else begin
      above_q     <= above;
      next_seq_q  <= next_seq;
      none_free_q <= &timed_out_q;
    end
  end

  // NEXT STATE
  logic              accept;
  logic              resp_match;
  logic              expire;
  logic              decide;
  tm_outcome_e       decide_outcome;
  logic        [7:0] decide_service;

  assign accept = doorbell_i && state_q == SlotIdle && (fatal_i || !none_free_q);
  assign resp_match = resp_valid_i && state_q == SlotWait && resp_i.seq == seq_q;
  assign expire = state_q == SlotWait && tick_i && ticks_q >= {1'b0, tm_timeout_i};

  // The timeout decision is also formed on its own for the number mark, which
  // keeps the walk's lap signal out of that mark's logic.
  logic timeout_now;

  assign timeout_now = state_q == SlotWait && !resp_match && !lose_i && expire;

  always_comb begin
    state_d        = state_q;
    decide         = 1'b0;
    decide_outcome = TmOutNone;
    decide_service = 8'h00;
    case (state_q)
      SlotIdle: begin
        if (accept) begin
          if (fatal_i) begin
            decide         = 1'b1;
            decide_outcome = TmOutDeviceLost;
          end else if (!tm_func_known(req_i.func)) begin
            decide         = 1'b1;
            decide_outcome = TmOutInvalid;
          end else begin
            state_d = SlotWalk;
          end
        end
      end
      SlotWalk: begin
        if (lose_i) begin
          decide         = 1'b1;
          decide_outcome = TmOutDeviceLost;
        end else if (lap_done_i) begin
          if (tm_walk_kind(req_q.func) == WalkTask && !found_q) begin
            decide         = 1'b1;
            decide_outcome = TmOutNotFound;
          end else begin
            state_d = SlotSend;
          end
        end
      end
      SlotSend: begin
        // The request stays offered until it is taken, even after a device-lost verdict.
        if (req_ready_i) begin
          if (lose_i || lose_pending_q) begin
            decide         = 1'b1;
            decide_outcome = TmOutDeviceLost;
          end else begin
            state_d = SlotWait;
          end
        end
      end
      SlotWait: begin
        if (resp_match) begin
          decide         = 1'b1;
          decide_outcome = resp_i.rejected ? TmOutRejected : TmOutDevice;
          decide_service = resp_i.rejected ? 8'h00 : resp_i.service_resp;
        end else if (lose_i) begin
          decide         = 1'b1;
          decide_outcome = TmOutDeviceLost;
        end else if (expire) begin
          decide         = 1'b1;
          decide_outcome = TmOutTimedOut;
        end
      end
      SlotPost: begin
        if (cpl_ready_i) begin
          state_d = SlotIdle;
        end
      end
      default: state_d = SlotIdle;
    endcase
    if (decide) begin
      state_d = SlotPost;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SlotIdle;
      req_q          <= '0;
      seq_q          <= '1;
      timed_out_q    <= '0;
      found_q        <= 1'b0;
      found_tag_q    <= '0;
      found_lun_q    <= '0;
      ticks_q        <= '0;
      lose_pending_q <= 1'b0;
      outcome_q      <= TmOutNone;
      service_q      <= '0;
      result_q       <= 1'b0;
      late_q         <= 1'b0;
      late_seq_q     <= '0;
      timeout_q      <= 1'b0;
    end else begin
      state_q   <= state_d;
      result_q  <= decide;
      timeout_q <= timeout_now;

      if (accept) begin
        req_q          <= req_i;
        outcome_q      <= TmOutNone;
        service_q      <= '0;
        found_q        <= 1'b0;
        lose_pending_q <= 1'b0;
        if (!fatal_i && tm_func_known(req_i.func)) begin
          seq_q <= late_first ? late_seq_q : next_seq_q;
        end
      end

      if (decide) begin
        outcome_q <= decide_outcome;
        service_q <= decide_service;
      end

      if (found_i && state_q == SlotWalk) begin
        found_q     <= 1'b1;
        found_tag_q <= found_tag_i;
        found_lun_q <= found_lun_i;
      end

      if (state_q == SlotSend && lose_i) begin
        lose_pending_q <= 1'b1;
      end

      if (state_q == SlotSend) begin
        ticks_q <= '0;
      end else if (state_q == SlotWait && tick_i) begin
        ticks_q <= ticks_q + 16'd1;
      end

      // A late answer frees the number of its timed-out request.
      late_q     <= resp_valid_i && !resp_match;
      late_seq_q <= resp_i.seq;
      if (resp_valid_i && !resp_match) begin
        timed_out_q[resp_i.seq] <= 1'b0;
      end
      if (timeout_now) begin
        timed_out_q[seq_q] <= 1'b1;
      end
      if (clear_held_i && state_q == SlotIdle) begin
        timed_out_q <= '0;
      end
    end
  end

  // WALK
  assign join_o = accept && state_d == SlotWalk;
  assign in_walk_o = state_q == SlotWalk;
  assign crit_o = '{
          kind: tm_walk_kind(req_q.func),
          lun: req_q.lun,
          sq_id: req_q.sq_id,
          cmd_id: req_q.cmd_id,
          own_valid: IsEsc && own_valid_i,
          own_tag: own_tag_i
      };

  // REQUEST
  lun_t req_lun;
  tag_t req_target;

  always_comb begin
    req_lun    = req_q.lun;
    req_target = '0;
    if (tm_walk_kind(req_q.func) == WalkTask) begin
      req_lun    = found_lun_q;
      req_target = found_tag_q;
    end else if (req_q.func == TmTargetReset) begin
      req_lun = '0;
    end
  end

  assign req_valid_o = state_q == SlotSend;
  assign req_o = '{
          task_tag: {seq_q, SlotIdx},
          func: req_q.func,
          lun: req_lun,
          target_tag: req_target
      };
  // The doorbell cycle is held by the parent from the doorbell itself, which
  // keeps the accept decode off the transmit builder's command pick.
  assign hold_o = state_q == SlotWalk || state_q == SlotSend;

  // ENTRY
  logic names_target;

  assign names_target = IsEsc || tm_walk_kind(req_q.func) == WalkTask;
  assign cpl_valid_o = state_q == SlotPost;
  assign cpl_o = '{
          slot: SlotIdx,
          func: req_q.func,
          sq_id: names_target ? req_q.sq_id : '0,
          cmd_id: names_target ? req_q.cmd_id : '0,
          response: tm_entry_resp(outcome_q, service_q)
      };

  // STATUS AND RESULT
  assign status_o = '{
          busy: state_q != SlotIdle || (none_free_q && !fatal_i),
          outcome: outcome_q,
          service_resp: service_q,
          req: req_q
      };
  assign idle_o = state_q == SlotIdle;
  assign none_free_o = none_free_q;
  assign late_o = late_q;

  // The scope results fan out to every tag, so they are registered from the
  // decision. A decision in the idle state is a device-lost or invalid
  // outcome, which neither answers nor fails a scope, so the request register
  // is never read before it is loaded.
  logic decide_aborts;
  logic answer_scope_q;
  logic fail_scope_q;

  assign decide_aborts = decide && tm_func_aborts(req_q.func);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_scope_q <= 1'b0;
      fail_scope_q   <= 1'b0;
    end else begin
      answer_scope_q <= decide_aborts && decide_outcome == TmOutDevice && tm_success(
          decide_service
      );
      fail_scope_q <= decide_aborts && (decide_outcome == TmOutRejected
          || decide_outcome == TmOutTimedOut
          || (decide_outcome == TmOutDevice && !tm_success(
          decide_service
      )));
    end
  end

  assign result_o = result_q;
  assign outcome_o = outcome_q;
  assign aborts_o = state_q != SlotIdle && tm_func_aborts(req_q.func);
  assign answer_scope_o = answer_scope_q;
  assign fail_scope_o = fail_scope_q;
  assign timeout_o = timeout_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); req_stable_a :
  assert property (req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o));
  cpl_stable_a :
  assert property (cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o));
  result_post_a :
  assert property (result_o |-> state_q == SlotPost);
  seq_fresh_a :
  assert property (req_valid_o |-> !timed_out_q[seq_q]);
  timeout_now_a :
  assert property (timeout_now == (decide && decide_outcome == TmOutTimedOut));
  above_idle_a :
  assert property (state_q == SlotIdle |-> above_q == above);
  busy_after_doorbell_a :
  assert property (accept |=> status_o.busy);
  lap_in_walk_a :
  assert property (lap_done_i |-> state_q == SlotWalk);
  answer_scope_a :
  assert property (answer_scope_o == (result_o && aborts_o && outcome_q == TmOutDevice
                   && tm_success(
      service_q
  )));
  fail_scope_a :
  assert property (fail_scope_o == (result_o && aborts_o && (outcome_q == TmOutRejected
                   || outcome_q == TmOutTimedOut
                   || (outcome_q == TmOutDevice && !tm_success(
      service_q
  )))));
`endif

endmodule
