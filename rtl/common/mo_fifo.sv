// Flip-flop FIFO with a registered output stage, or a ring read in place as an option.
module mo_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    parameter bit RingOutput = 1'b0,  // head read from the ring by a registered pointer
    parameter bit CheckInputStable = 1'b1,  // off behind a mux that may switch a waiting input
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [CountWidth-1:0] count_t;

  logic   push;
  logic   pop;
  count_t count_q;
  logic   out_valid_q;

  assign in_ready_o  = (count_q != FullCount);
  assign out_valid_o = out_valid_q;
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_q && out_ready_i;

  if (!RingOutput) begin : gen_output_stage
    // The output register holds one entry and the ring holds the rest.
    localparam int unsigned RingDepth = Depth - 1;
    localparam int unsigned RingPtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1;

    logic  out_load;
    logic  ring_empty;
    data_t out_data_q;
    data_t ring_head;

    assign out_data_o = out_data_q;
    assign out_load   = !out_valid_q || pop;

    // OCCUPANCY
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (flush_i) begin
        count_q <= '0;
      end else if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end

    // OUTPUT STAGE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else if (flush_i) begin
        out_valid_q <= 1'b0;
      end else if (out_load) begin
        out_valid_q <= !ring_empty || push;
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_load) begin
        out_data_q <= ring_empty ? in_data_i : ring_head;
      end
    end

    // RING
    if (RingDepth == 0) begin : gen_no_ring
      assign ring_empty = 1'b1;
      assign ring_head  = in_data_i;
    end else begin : gen_ring
      data_t                    ring_q       [RingDepth];
      logic  [RingPtrWidth-1:0] wr_ptr_q;
      logic  [RingPtrWidth-1:0] rd_ptr_q;
      logic  [  CountWidth-1:0] ring_count_q;
      logic                     ring_push;
      logic                     ring_pop;

      // An entry bypasses the ring only when the ring is empty and the output is free.
      assign ring_pop   = out_load && !ring_empty;
      assign ring_push  = push && !(out_load && ring_empty);

      assign ring_empty = (ring_count_q == '0);

      // The read mux covers only real entries, so a pointer past the end reads entry 0.
      always_comb begin
        ring_head = ring_q[0];
        for (int unsigned i = 1; i < RingDepth; i++) begin
          if (rd_ptr_q == RingPtrWidth'(i)) begin
            ring_head = ring_q[i];
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_ptr_q     <= '0;
          rd_ptr_q     <= '0;
          ring_count_q <= '0;
        end else if (flush_i) begin
          wr_ptr_q     <= '0;
          rd_ptr_q     <= '0;
          ring_count_q <= '0;
        end else begin
          if (ring_push) begin
            wr_ptr_q <= (wr_ptr_q == RingPtrWidth'(RingDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
          end
          if (ring_pop) begin
            rd_ptr_q <= (rd_ptr_q == RingPtrWidth'(RingDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
          end
          if (ring_push && !ring_pop) begin
            ring_count_q <= ring_count_q + 1'b1;
          end else if (ring_pop && !ring_push) begin
            ring_count_q <= ring_count_q - 1'b1;
          end
        end
      end

      // The free slot takes the input in every cycle, pushed or not, so the write
      // enables come from registers and a late pop never fans out to the ring. A
      // full ring means a full FIFO, so no push is lost to the full gate.
      logic ring_full;
      assign ring_full = (ring_count_q == CountWidth'(RingDepth));

      always_ff @(posedge clk_i) begin
        if (!ring_full) begin
          ring_q[wr_ptr_q] <= in_data_i;
        end
      end

`ifndef SYNTHESIS
      ring_count_range_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ring_count_q <= CountWidth'(RingDepth));
      ring_consistent_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       count_q == ring_count_q + CountWidth'(out_valid_q));
      ring_push_free_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ring_push |-> !ring_full);
`endif
    end
  end else begin : gen_ring_output
    // Only the pointers, the count and the valid flag see out_ready_i, and the
    // count keeps its neighbours in registers so that a handshake only picks
    // one. Synthesis would otherwise steer the handshake into the operand of
    // one shared adder and leave the whole carry chain behind it.
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

    data_t                 ring_q                       [Depth];
    logic   [PtrWidth-1:0] wr_ptr_q;
    logic   [PtrWidth-1:0] rd_ptr_q;
    count_t                count_up_q;  // count_q + 1
    count_t                count_down_q;  // count_q - 1
    logic                  one_left;

    assign one_left = (count_q == count_t'(1));

    // The read mux covers only real entries, so a pointer past the end reads entry 0.
    always_comb begin
      out_data_o = ring_q[0];
      for (int unsigned i = 1; i < Depth; i++) begin
        if (rd_ptr_q == PtrWidth'(i)) begin
          out_data_o = ring_q[i];
        end
      end
    end

    // OCCUPANCY
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q      <= '0;
        count_up_q   <= count_t'(1);
        count_down_q <= '1;
        out_valid_q  <= 1'b0;
      end else if (flush_i) begin
        count_q      <= '0;
        count_up_q   <= count_t'(1);
        count_down_q <= '1;
        out_valid_q  <= 1'b0;
      end else begin
        out_valid_q <= push || (out_valid_q && !(pop && one_left));
        if (push && !pop) begin
          count_q      <= count_up_q;
          count_up_q   <= count_up_q + 1'b1;
          count_down_q <= count_q;
        end else if (pop && !push) begin
          count_q      <= count_down_q;
          count_up_q   <= count_q;
          count_down_q <= count_down_q - 1'b1;
        end
      end
    end

    // RING
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end

    // The free slot takes the input in every cycle, pushed or not. The head is
    // never overwritten while valid, because only a full FIFO has its write
    // pointer on a valid entry.
    always_ff @(posedge clk_i) begin
      if (in_ready_o) begin
        ring_q[wr_ptr_q] <= in_data_i;
      end
    end

`ifndef SYNTHESIS
    count_neighbours_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count_up_q == count_q + 1'b1 && count_down_q == count_q - 1'b1);
    pointer_gap_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (count_q == FullCount || count_q == '0) == (wr_ptr_q == rd_ptr_q));
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Depth < 1) begin : gen_depth_check
    $error("mo_fifo needs Depth >= 1");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Occupancy
  no_overflow_a :
  assert property (push |-> count_q < FullCount || pop);
  // The bound is constant when Depth + 1 is a power of two.
  // verilator lint_off CMPCONST
  count_range_a :
  assert property (count_q <= FullCount);
  // verilator lint_on CMPCONST
  no_underflow_a :
  assert property (out_valid_o |-> count_q != '0);
  valid_matches_count_a :
  assert property (out_valid_o == (count_q != '0));
  // Handshakes
  out_stable_a :
  assert property (out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o));
  if (CheckInputStable) begin : gen_input_check
    in_stable_a :
    assert property (in_valid_i && !in_ready_o && !flush_i |=> in_valid_i && $stable(in_data_i));
  end
`endif

endmodule
