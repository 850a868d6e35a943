// Weighted round-robin choice of the next submission queue to read from.
module mo_sqf_wrr
  import mo_pkg::*;
#(
    parameter int unsigned NumQueues = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic    [NumQueues-1:0] queue_enable_i,
    input  sq_cfg_t [NumQueues-1:0] sq_cfg_i,
    input  qptr_t   [NumQueues-1:0] sq_tail_i,
    input  logic    [NumQueues-1:0] halted_i,
    input  logic                    room_i,          // slot and request credit free
    output logic                    pick_o,          // a read is committed this cycle
    output qid_t                    pick_qid_o,
    output logic                    read_valid_o,    // the pick of the previous cycle
    output qptr_t                   read_index_o,
    output addr_t                   read_base_o
);

  localparam int unsigned IdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned DoubleWidth = 2 * NumQueues;
  localparam int unsigned GroupSize = (DoubleWidth >= 8) ? 8 : DoubleWidth;
  localparam int unsigned NumGroups = (DoubleWidth + GroupSize - 1) / GroupSize;
  localparam int unsigned PaddedWidth = NumGroups * GroupSize;

  qptr_t [  NumQueues-1:0] fetch_head_q;
  qptr_t [  NumQueues-1:0] head_next1_q;  // successor of the fetch head
  qptr_t [  NumQueues-1:0] head_next2_q;  // successor of head_next1_q
  qptr_t [  NumQueues-1:0] head_after2;
  logic  [  NumQueues-1:0] work0_q;  // at least one entry past the head
  logic  [  NumQueues-1:0] work1_q;  // at least two
  logic  [  NumQueues-1:0] request;  // without the shared room and enable terms
  logic  [  NumQueues-1:0] turn_hit;
  logic  [  NumQueues-1:0] end_if_granted;
  logic  [  NumQueues-1:0] grant_next;
  logic  [   IdxWidth-1:0] next_idx;
  logic                    grant_ends_q;  // the held grant ends its turn when picked
  logic  [            7:0] grant_weight;
  logic  [            7:0] grant_weight_q;  // WEIGHT of the held grant, taken with grant_ends_q
  logic  [  NumQueues-1:0] weight_single;
  logic  [  NumQueues-1:0] mask_q;  // queues above the last turn
  logic  [  NumQueues-1:0] mask_above;
  logic  [  NumQueues-1:0] mask_above_q;  // queues above the held grant
  logic  [PaddedWidth-1:0] both_request;
  logic  [PaddedWidth-1:0] first_in_group;
  logic  [  NumGroups-1:0] group_any;
  logic  [PaddedWidth-1:0] first_in_group_q;
  logic  [  NumGroups-1:0] group_any_q;
  logic  [  NumGroups-1:0] first_group;
  logic  [PaddedWidth-1:0] both_grant;
  logic  [  NumQueues-1:0] grant;
  logic                    grant_valid_q;
  logic  [  NumQueues-1:0] grant_q;
  logic  [   IdxWidth-1:0] grant_idx;
  logic                    grant_live;
  logic                    turn_end;

  logic                    turn_valid_q;
  logic  [  NumQueues-1:0] turn_q;
  logic  [            7:0] credit_q;  // credit held before the latest pick
  logic  [            7:0] credit_left;
  logic                    credit_last_q;
  logic                    same_turn;
  qptr_t                   index_sel;
  addr_t                   base_sel;

  // FETCH HEAD SUCCESSORS
  // The two heads after the fetch head are kept in registers and move up on a
  // pick, so the work flags see no add. Only the new second successor is worked
  // out, with a carry-free test of its wrap.
  function automatic logic sum_is(input logic [QueueSizeWidth-1:0] a,
                                  input logic [QueueSizeWidth-1:0] b,
                                  input logic [QueueSizeWidth-1:0] c);
    logic [QueueSizeWidth-1:0] carry;
    carry  = (a & b) | ((a ^ b) & ~c);
    sum_is = ((a ^ b ^ c) == {carry[QueueSizeWidth-2:0], 1'b0}) && !carry[QueueSizeWidth-1];
  endfunction

  for (genvar n = 0; n < NumQueues; n++) begin : gen_next
    logic wrap;

    assign wrap = sum_is({1'b0, head_next2_q[n]}, QueueSizeWidth'(1), sq_cfg_i[n].size);
    assign head_after2[n] = wrap ? '0 : head_next2_q[n] + 1'b1;
  end

  // WORK FLAGS
  // The flags describe the head after this cycle's pick. A disabled queue clears
  // its flags, because its head is being reset under them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work0_q <= '0;
      work1_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NumQueues; n++) begin
        logic has0;
        logic has1;
        logic has2;

        has0 = queue_enable_i[n] && (sq_tail_i[n] != fetch_head_q[n]);
        has1 = has0 && (sq_tail_i[n] != head_next1_q[n]);
        has2 = has1 && (sq_tail_i[n] != head_next2_q[n]);
        if (pick_o && grant_q[n]) begin
          work0_q[n] <= has1;
          work1_q[n] <= has2;
        end else begin
          work0_q[n] <= has0;
          work1_q[n] <= has1;
        end
      end
    end
  end

  // REQUESTS
  // Each queue has its turn end worked out a cycle ahead of the pick. Picks are
  // three cycles apart, so the turn state it reads is current, and a tail that
  // has just grown can only end a turn early.
  always_comb begin
    for (int unsigned n = 0; n < NumQueues; n++) begin
      request[n] = work0_q[n] && queue_enable_i[n] && !halted_i[n];
      weight_single[n] = (sq_cfg_i[n].weight <= 8'd1);
      turn_hit[n] = turn_valid_q && turn_q[n];
      end_if_granted[n] = (turn_hit[n] ? credit_last_q : weight_single[n]) || !work1_q[n];
    end
  end

  // ARBITER
  // Round robin in two register stages, with the pick made from the held grant in
  // a third cycle, so the arbiter never sits in front of the pick and the state it
  // updates. Masked requests sit below a second copy of all requests, and the
  // lowest set bit of the double vector is the grant. The first stage finds the
  // lowest bit of each group of eight, the second the lowest group. The first
  // stage is stale in the cycle after a pick, so no grant is taken then, and a
  // queue is picked at most every third cycle. That is still faster than
  // descriptor bursts fill the read channel. A held grant whose queue no longer
  // requests is dropped.
  assign both_request = PaddedWidth'({request, request & mask_q});

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      logic seen;

      seen = 1'b0;
      for (int unsigned b = 0; b < GroupSize; b++) begin
        first_in_group[g*GroupSize+b] = both_request[g*GroupSize+b] && !seen;
        seen = seen || both_request[g*GroupSize+b];
      end
      group_any[g] = seen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_in_group_q <= '0;
      group_any_q      <= '0;
    end else begin
      first_in_group_q <= first_in_group;
      group_any_q      <= group_any;
    end
  end

  always_comb begin
    logic seen;

    seen = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      first_group[g] = group_any_q[g] && !seen;
      seen = seen || group_any_q[g];
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      for (int unsigned b = 0; b < GroupSize; b++) begin
        both_grant[g*GroupSize+b] = first_in_group_q[g*GroupSize+b] && first_group[g];
      end
    end
    grant = both_grant[NumQueues-1:0] | both_grant[DoubleWidth-1:NumQueues];
  end

  assign grant_live = grant_valid_q && ((request & grant_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
    end else if (!grant_valid_q) begin
      grant_valid_q <= (group_any_q != '0) && !read_valid_o;
      grant_q       <= grant;
    end else if (pick_o || !grant_live) begin
      grant_valid_q <= 1'b0;
    end
  end

  always_comb begin
    grant_idx = '0;
    for (int unsigned n = 0; n < NumQueues; n++) begin
      if (grant_q[n]) begin
        grant_idx = grant_idx | IdxWidth'(n);
      end
    end
  end

  // TURN END AND MASK AHEAD
  // The turn end and the mask that follows it are worked out for the grant that
  // will be held next cycle, so a pick only enables the mask. The pointer moves
  // past the picked queue when its turn ends, and stays while the queue still has
  // credit, so that the same queue wins again.
  // WEIGHT can be rewritten in the pick cycle. A new turn therefore takes its
  // credit from the weight registered with its turn end, not from the live field.
  assign grant_next = grant_valid_q ? grant_q : grant;

  always_comb begin
    next_idx = '0;
    grant_weight = '0;
    for (int unsigned n = 0; n < NumQueues; n++) begin
      if (grant_next[n]) begin
        next_idx = next_idx | IdxWidth'(n);
      end
      grant_weight = grant_weight | ({8{grant_next[n]}} & sq_cfg_i[n].weight);
    end
    for (int unsigned n = 0; n < NumQueues; n++) begin
      mask_above[n] = (IdxWidth'(n) > next_idx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_ends_q   <= 1'b0;
      grant_weight_q <= 8'd1;
      mask_above_q   <= ~NumQueues'(1);
    end else begin
      grant_ends_q   <= (end_if_granted & grant_next) != '0;
      grant_weight_q <= grant_weight;
      mask_above_q   <= mask_above;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (turn_end) begin
      mask_q <= mask_above_q;
    end
  end

  // Room and the global enable are common to every queue, so they gate the pick
  // rather than the requests.
  assign pick_o      = grant_live && enable_i && room_i;
  assign pick_qid_o  = qid_t'(grant_idx);

  // TURN AND CREDIT
  // The turn ends on the last credit or when the queue has nothing left after
  // this read. The credit is loaded on every pick, because it is read only while
  // the turn is valid.
  assign credit_left = credit_q - 8'd1;
  assign same_turn   = (turn_hit & grant_q) != '0;
  assign turn_end    = pick_o && grant_ends_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q  <= 1'b0;
      turn_q        <= '0;
      credit_q      <= '0;
      credit_last_q <= 1'b0;
    end else if (pick_o) begin
      turn_valid_q  <= !turn_end;
      turn_q        <= grant_q;
      credit_q      <= same_turn ? credit_left : grant_weight_q;
      credit_last_q <= same_turn ? (credit_q == 8'd3) : (grant_weight_q == 8'd2);
    end
  end

  // FETCH HEADS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_head_q <= '0;
      head_next1_q <= {NumQueues{QueuePtrWidth'(1)}};
      head_next2_q <= {NumQueues{QueuePtrWidth'(2)}};
    end else begin
      for (int unsigned n = 0; n < NumQueues; n++) begin
        if (!queue_enable_i[n]) begin
          fetch_head_q[n] <= '0;
          head_next1_q[n] <= (sq_cfg_i[n].size == QueueSizeWidth'(1)) ? '0 : QueuePtrWidth'(1);
          head_next2_q[n] <= (sq_cfg_i[n].size == QueueSizeWidth'(2)) ? '0
                           : (sq_cfg_i[n].size == QueueSizeWidth'(1)) ? QueuePtrWidth'(1)
                           : QueuePtrWidth'(2);
        end else if (pick_o && grant_q[n]) begin
          fetch_head_q[n] <= head_next1_q[n];
          head_next1_q[n] <= head_next2_q[n];
          head_next2_q[n] <= head_after2[n];
        end
      end
    end
  end

  // READ STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o <= 1'b0;
    end else begin
      read_valid_o <= pick_o;
    end
  end

  // The address follows the held grant in every cycle and is read only after a
  // pick, so the grant is an AND-OR select with no enable behind it.
  always_comb begin
    index_sel = '0;
    base_sel  = '0;
    for (int unsigned n = 0; n < NumQueues; n++) begin
      index_sel = index_sel | ({QueuePtrWidth{grant_q[n]}} & fetch_head_q[n]);
      base_sel  = base_sel | ({AddrWidth{grant_q[n]}} & sq_cfg_i[n].base);
    end
  end

  always_ff @(posedge clk_i) begin
    read_index_o <= index_sel;
    read_base_o  <= base_sel;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Invariants
  pick_has_room_a :
  assert property (pick_o |-> room_i && enable_i);
  pick_has_work_a :
  assert property (pick_o |-> sq_tail_i[pick_qid_o] != fetch_head_q[pick_qid_o]);
  pick_enabled_a :
  assert property (pick_o |-> queue_enable_i[grant_idx] && !halted_i[grant_idx]);
  grant_onehot_a :
  assert property (grant_valid_q |-> $onehot(grant_q));
  grant_first_a :
  assert property (!grant_valid_q && group_any_q != '0 |-> $onehot(grant));

  // Round robin reference for the two stages
  logic [NumQueues-1:0] ref_request_q;
  logic [NumQueues-1:0] ref_mask_q;
  logic [NumQueues-1:0] ref_grant;

  always_ff @(posedge clk_i) begin
    ref_request_q <= request;
    ref_mask_q    <= mask_q;
  end

  always_comb begin
    ref_grant = '0;
    for (int n = NumQueues - 1; n >= 0; n--) begin
      if (ref_request_q[n]) begin
        ref_grant = '0;
        ref_grant[n] = 1'b1;
      end
    end
    for (int n = NumQueues - 1; n >= 0; n--) begin
      if (ref_request_q[n] && ref_mask_q[n]) begin
        ref_grant = '0;
        ref_grant[n] = 1'b1;
      end
    end
  end

  grant_reference_a :
  assert property (!grant_valid_q && !read_valid_o |-> grant == ref_grant);
  logic [NumQueues-1:0] ref_end_if_granted_q;
  logic [NumQueues-1:0] ref_mask_next;

  always_ff @(posedge clk_i) begin
    ref_end_if_granted_q <= end_if_granted;
  end

  always_comb begin
    for (int unsigned n = 0; n < NumQueues; n++) begin
      ref_mask_next[n] = (IdxWidth'(n) > grant_idx);
    end
  end

  turn_end_reference_a :
  assert property (grant_valid_q |-> grant_ends_q == ((ref_end_if_granted_q & grant_q) != '0));
  mask_reference_a :
  assert property (grant_valid_q |-> mask_above_q == ref_mask_next);

  for (genvar n = 0; n < NumQueues; n++) begin : gen_head_a
    logic  [QueueSizeWidth-1:0] ref_plus1;
    logic  [QueueSizeWidth-1:0] ref_plus2;
    qptr_t                      ref_next1;
    qptr_t                      ref_next2;

    assign ref_plus1 = {1'b0, fetch_head_q[n]} + QueueSizeWidth'(1);
    assign ref_plus2 = {1'b0, fetch_head_q[n]} + QueueSizeWidth'(2);
    assign ref_next1 = (ref_plus1 == sq_cfg_i[n].size) ? '0 : ref_plus1[QueuePtrWidth-1:0];
    assign ref_next2 = (ref_plus2 == sq_cfg_i[n].size) ? '0
                     : (ref_plus1 == sq_cfg_i[n].size) ? QueuePtrWidth'(1)
                     : ref_plus2[QueuePtrWidth-1:0];

    head_successors_a :
    assert property (queue_enable_i[n] |-> head_next1_q[n] == ref_next1
                     && head_next2_q[n] == ref_next2);
    head_in_range_a :
    assert property (queue_enable_i[n] |-> {1'b0, fetch_head_q[n]} < sq_cfg_i[n].size);
    head_zero_a :
    assert property (!queue_enable_i[n] |=> fetch_head_q[n] == '0);
  end
  turn_onehot_a :
  assert property (turn_valid_q |-> $onehot(turn_q));
  credit_left_a :
  assert property (turn_valid_q |-> credit_q >= 8'd2);
  credit_last_a :
  assert property (turn_valid_q |-> credit_last_q == (credit_q == 8'd2));

  // Turn length against WEIGHT before and at the first pick
  logic [NumQueues-1:0][7:0] ref_weight_q;
  logic [          7:0]      ref_weight_now;
  logic [          7:0]      ref_weight_before;
  logic [          8:0]      ref_turn_limit_q;
  logic [          8:0]      ref_turn_count_q;

  always_comb begin
    ref_weight_now    = '0;
    ref_weight_before = '0;
    for (int unsigned n = 0; n < NumQueues; n++) begin
      if (grant_q[n]) begin
        ref_weight_now    = sq_cfg_i[n].weight;
        ref_weight_before = ref_weight_q[n];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned n = 0; n < NumQueues; n++) begin
      ref_weight_q[n] <= sq_cfg_i[n].weight;
    end
    if (pick_o && same_turn) begin
      ref_turn_count_q <= ref_turn_count_q + 9'd1;
    end else if (pick_o) begin
      ref_turn_count_q <= 9'd1;
      ref_turn_limit_q <= 9'((ref_weight_now > ref_weight_before) ? ref_weight_now
                                                                   : ref_weight_before);
    end
  end

  turn_length_a :
  assert property (pick_o && same_turn |-> ref_turn_count_q < ref_turn_limit_q);
  work_flags_a :
  assert property ((work1_q & ~work0_q) == '0);
`endif

endmodule
