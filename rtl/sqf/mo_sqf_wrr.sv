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

  qptr_t [NumQueues-1:0] fetch_head_q;
  qptr_t [NumQueues-1:0] head_next1;
  qptr_t [NumQueues-1:0] head_next2;
  logic  [NumQueues-1:0] work0_q;  // at least one entry past the head
  logic  [NumQueues-1:0] work1_q;  // at least two
  logic  [NumQueues-1:0] work2_q;  // at least three
  logic  [NumQueues-1:0] last_pick_q;
  logic  [NumQueues-1:0] request;  // without the shared room and enable terms
  logic  [NumQueues-1:0] more_after;
  logic  [NumQueues-1:0] weight_single;
  logic  [NumQueues-1:0] grant;
  logic  [ IdxWidth-1:0] grant_idx;
  logic                  any_request;
  logic                  turn_end;

  logic                  turn_valid_q;
  logic  [NumQueues-1:0] turn_q;
  logic  [          7:0] credit_q;
  logic                  credit_last_q;
  logic                  same_turn;
  logic                  last_credit;
  logic  [          7:0] credit_start;
  logic  [          7:0] weight_sel;

  // FETCH HEAD SUCCESSORS
  for (genvar n = 0; n < NumQueues; n++) begin : gen_next
    logic [QueueSizeWidth-1:0] plus1;
    logic [QueueSizeWidth-1:0] plus2;
    logic                      wrap1;
    logic                      wrap2;

    assign plus1 = {1'b0, fetch_head_q[n]} + QueueSizeWidth'(1);
    assign plus2 = {1'b0, fetch_head_q[n]} + QueueSizeWidth'(2);
    assign wrap1 = (plus1 == sq_cfg_i[n].size);
    assign wrap2 = (plus2 == sq_cfg_i[n].size);

    assign head_next1[n] = wrap1 ? '0 : plus1[QueuePtrWidth-1:0];
    assign head_next2[n] = wrap2 ? '0 : wrap1 ? QueuePtrWidth'(1) : plus2[QueuePtrWidth-1:0];
  end

  // WORK FLAGS
  // The flags are registered, so they lag the fetch head by one cycle. A queue
  // picked in the previous cycle reads the next deeper flag to make up for it.
  // A disabled queue clears its flags, because its head is being reset under them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work0_q <= '0;
      work1_q <= '0;
      work2_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NumQueues; n++) begin
        work0_q[n] <= queue_enable_i[n] && (sq_tail_i[n] != fetch_head_q[n]);
        work1_q[n] <= queue_enable_i[n] && (sq_tail_i[n] != fetch_head_q[n]) &&
            (sq_tail_i[n] != head_next1[n]);
        work2_q[n] <= queue_enable_i[n] && (sq_tail_i[n] != fetch_head_q[n]) &&
            (sq_tail_i[n] != head_next1[n]) && (sq_tail_i[n] != head_next2[n]);
      end
    end
  end

  // REQUESTS
  // Room and the global enable are common to every request, so they gate the pick
  // after the arbiter rather than its inputs. Without a pick the grant is unused.
  always_comb begin
    for (int unsigned n = 0; n < NumQueues; n++) begin
      request[n] = (last_pick_q[n] ? work1_q[n] : work0_q[n]) && queue_enable_i[n] && !halted_i[n];
      more_after[n] = last_pick_q[n] ? work2_q[n] : work1_q[n];
      weight_single[n] = (sq_cfg_i[n].weight <= 8'd1);
    end
  end

  mo_rr_arb #(
      .NumReq(NumQueues)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (request),
      .accept_i   (turn_end),
      .valid_o    (any_request),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  assign pick_o     = any_request && enable_i && room_i;
  assign pick_qid_o = qid_t'(grant_idx);

  // TURN AND CREDIT
  // The arbiter keeps its pointer while a queue still has credit, so the same
  // queue wins again. The turn ends on the last credit or when the queue has
  // nothing left after this read.
  always_comb begin
    weight_sel = '0;
    for (int unsigned n = 0; n < NumQueues; n++) begin
      weight_sel = weight_sel | ({8{grant[n]}} & sq_cfg_i[n].weight);
    end
  end

  assign same_turn    = turn_valid_q && ((turn_q & grant) != '0);
  assign last_credit  = same_turn ? credit_last_q : ((weight_single & grant) != '0);
  assign credit_start = same_turn ? credit_q : weight_sel;
  assign turn_end     = pick_o && (last_credit || ((more_after & grant) == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q  <= 1'b0;
      turn_q        <= '0;
      credit_q      <= '0;
      credit_last_q <= 1'b0;
    end else if (pick_o) begin
      if (turn_end) begin
        turn_valid_q <= 1'b0;
      end else begin
        turn_valid_q  <= 1'b1;
        turn_q        <= grant;
        credit_q      <= credit_start - 8'd1;
        credit_last_q <= (credit_start == 8'd2);
      end
    end
  end

  // FETCH HEADS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_head_q <= '0;
      last_pick_q  <= '0;
    end else begin
      for (int unsigned n = 0; n < NumQueues; n++) begin
        if (!queue_enable_i[n]) begin
          fetch_head_q[n] <= '0;
        end else if (pick_o && grant[n]) begin
          fetch_head_q[n] <= head_next1[n];
        end
      end
      last_pick_q <= pick_o ? grant : '0;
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

  always_ff @(posedge clk_i) begin
    if (pick_o) begin
      read_index_o <= '0;
      read_base_o  <= '0;
      for (int unsigned n = 0; n < NumQueues; n++) begin
        if (grant[n]) begin
          read_index_o <= fetch_head_q[n];
          read_base_o  <= sq_cfg_i[n].base;
        end
      end
    end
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
  for (genvar n = 0; n < NumQueues; n++) begin : gen_head_a
    head_in_range_a :
    assert property (queue_enable_i[n] |-> {1'b0, fetch_head_q[n]} < sq_cfg_i[n].size);
    head_zero_a :
    assert property (!queue_enable_i[n] |=> fetch_head_q[n] == '0);
  end
  turn_onehot_a :
  assert property (turn_valid_q |-> $onehot(turn_q));
  credit_nonzero_a :
  assert property (turn_valid_q |-> credit_q != '0);
`endif

endmodule
