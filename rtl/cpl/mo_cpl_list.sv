// Pending tags of every completion queue, one linked list per queue.
module mo_cpl_list #(
    parameter int unsigned NumQueues = 32,
    parameter int unsigned NumTags = 256,
    localparam int unsigned QueueIdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1,
    localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     link_valid_i,
    input  logic [QueueIdxWidth-1:0] link_queue_i,
    input  logic [  TagIdxWidth-1:0] link_tag_i,
    input  logic [    NumQueues-1:0] pop_valid_i,      // one-hot, the queue of pop_queue_i
    input  logic [QueueIdxWidth-1:0] pop_queue_i,
    output logic [  TagIdxWidth-1:0] pop_tag_o,
    output logic [    NumQueues-1:0] nonempty_o,
    output logic [    NumQueues-1:0] nonempty_next_o,
    output logic                     empty_o
);

  localparam int unsigned CountWidth = $clog2(NumTags + 1);

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [CountWidth-1:0] count_t;

  tag_idx_t head_q[NumQueues];
  tag_idx_t tail_q[NumQueues];
  count_t count_q[NumQueues];
  count_t count_up_q[NumQueues];  // count_q + 1
  count_t count_down_q[NumQueues];  // count_q - 1
  tag_idx_t next_q[NumTags];
  tag_idx_t popped_tag_q;
  logic [NumQueues-1:0] advance_q;  // the head moves to the popped tag's successor
  tag_idx_t pop_next;

  // POP
  // Pops are at least two cycles apart, so a head moves in the cycle after its
  // pop. This keeps the read of the head and the read of its successor in
  // separate cycles. A head left by an emptied list or set by a new tag in the
  // pop cycle does not move.
  assign pop_tag_o = head_q[pop_queue_i];
  assign pop_next  = next_q[popped_tag_q];

  always_ff @(posedge clk_i) begin
    if (pop_valid_i != '0) begin
      popped_tag_q <= pop_tag_o;
    end
  end

  // NEXT POINTERS
  // The tail of an empty list is stale and may name a tag now queued elsewhere,
  // so its pointer is left alone. Pointers are read only after being written,
  // and are not reset.
  always_ff @(posedge clk_i) begin
    if (link_valid_i && nonempty_o[link_queue_i]) begin
      next_q[tail_q[link_queue_i]] <= link_tag_i;
    end
  end

  // HEAD, TAIL AND COUNT
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic link_here;
    logic pop_here;
    logic restart;

    assign link_here = link_valid_i && (link_queue_i == queue_idx_t'(q));
    assign pop_here = pop_valid_i[q];

    // The new tag becomes the head of an empty list, or of one emptied this cycle.
    assign restart = link_here && ((count_q[q] == '0) || (pop_here && (count_q[q] == count_t'(1))));

    // The next occupancy is decided without the count's adder, because it feeds
    // the completion queue choice.
    assign nonempty_next_o[q] = link_here || (nonempty_o[q] && !(pop_here && (count_q[q] == count_t'(1))));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[q]       <= '0;
        tail_q[q]       <= '0;
        count_q[q]      <= '0;
        count_up_q[q]   <= count_t'(1);
        count_down_q[q] <= '1;
        advance_q[q]    <= 1'b0;
      end else begin
        advance_q[q] <= pop_here && !restart && (count_q[q] != count_t'(1));
        if (restart) begin
          head_q[q] <= link_tag_i;
        end else if (advance_q[q]) begin
          head_q[q] <= pop_next;
        end
        if (link_here) begin
          tail_q[q] <= link_tag_i;
        end

        // A pop only picks a neighbour of the count, which are kept in registers
        // to keep the pop off the adders.
        if (link_here && !pop_here) begin
          count_q[q]      <= count_up_q[q];
          count_up_q[q]   <= count_up_q[q] + 1'b1;
          count_down_q[q] <= count_q[q];
        end else if (pop_here && !link_here) begin
          count_q[q]      <= count_down_q[q];
          count_up_q[q]   <= count_q[q];
          count_down_q[q] <= count_down_q[q] - 1'b1;
        end
      end
    end

    assign nonempty_o[q] = (count_q[q] != '0);
  end

  assign empty_o = (nonempty_o == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); link_queue_range_a :
  assert property (link_valid_i |-> 32'(link_queue_i) < NumQueues);
  pop_queue_range_a :
  assert property (pop_valid_i != '0 |-> 32'(pop_queue_i) < NumQueues);
  pop_queue_a :
  assert property (pop_valid_i != '0 |-> $onehot(pop_valid_i) && pop_valid_i[pop_queue_i]);
  pop_nonempty_a :
  assert property (pop_valid_i != '0 |-> nonempty_o[pop_queue_i]);
  pop_spacing_a :
  assert property (pop_valid_i != '0 |=> pop_valid_i == '0);
  advance_onehot_a :
  assert property ($onehot0(advance_q));

  for (genvar q = 0; q < NumQueues; q++) begin : gen_checks
    count_range_a :
    assert property (32'(count_q[q]) <= NumTags);
    count_neighbours_a :
    assert property (count_up_q[q] == count_q[q] + 1'b1 && count_down_q[q] == count_q[q] - 1'b1);
    nonempty_next_a :
    assert property (nonempty_next_o[q] |=> nonempty_o[q]);
    empty_next_a :
    assert property (!nonempty_next_o[q] |=> !nonempty_o[q]);
  end
`endif

endmodule
