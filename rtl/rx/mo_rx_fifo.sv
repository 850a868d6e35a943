// Flip-flop FIFO whose slot write enables come from registers alone.
module mo_rx_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    parameter bit OutReg = 1'b1  // data leaves from a register, else from the slots
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  // With an output register, that register holds the oldest entry and the
  // slots hold the rest.
  localparam int unsigned SlotCount = OutReg ? Depth - 1 : Depth;
  localparam int unsigned CountWidth = $clog2(SlotCount + 1);
  localparam int unsigned DataWidth = $bits(data_t);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(SlotCount);

  typedef logic [DataWidth-1:0] word_t;
  typedef logic [SlotCount-1:0] sel_t;

  logic                   push;
  logic                   pop;
  logic                   slot_push;
  logic                   slot_pop;
  word_t                  slot_q                           [SlotCount];
  word_t                  head;
  sel_t                   wr_sel_q;  // one-hot free slot
  sel_t                   rd_sel_q;  // one-hot oldest slot
  sel_t                   wr_sel_next;
  sel_t                   rd_sel_next;
  logic  [CountWidth-1:0] count_q;  // entries in the slots
  logic                   full_q;
  logic                   empty_q;

  // SLOTS
  // The free slot takes the input in every cycle, pushed or not, so a late
  // push or pop moves only the pointers and never fans out to the slots.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SlotCount; i++) begin
      if (wr_sel_q[i] && !full_q) begin
        slot_q[i] <= word_t'(in_data_i);
      end
    end
  end

  always_comb begin
    head = '0;
    for (int unsigned i = 0; i < SlotCount; i++) begin
      head = head | (slot_q[i] & {DataWidth{rd_sel_q[i]}});
    end
  end

  if (SlotCount > 1) begin : gen_rotate
    assign wr_sel_next = {wr_sel_q[SlotCount-2:0], wr_sel_q[SlotCount-1]};
    assign rd_sel_next = {rd_sel_q[SlotCount-2:0], rd_sel_q[SlotCount-1]};
  end else begin : gen_one_slot
    assign wr_sel_next = wr_sel_q;
    assign rd_sel_next = rd_sel_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_sel_q <= sel_t'(1);
      rd_sel_q <= sel_t'(1);
      count_q  <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (slot_push) begin
        wr_sel_q <= wr_sel_next;
      end
      if (slot_pop) begin
        rd_sel_q <= rd_sel_next;
      end
      if (slot_push && !slot_pop) begin
        count_q <= count_q + 1'b1;
        full_q  <= (count_q == FullCount - 1'b1);
        empty_q <= 1'b0;
      end else if (slot_pop && !slot_push) begin
        count_q <= count_q - 1'b1;
        full_q  <= 1'b0;
        empty_q <= (count_q == CountWidth'(1));
      end
    end
  end

  // The slots fill only behind a valid output register, so full slots are a
  // full FIFO in both forms.
  assign in_ready_o = !full_q;
  assign push       = in_valid_i && !full_q;

  // OUTPUT
  if (OutReg) begin : gen_out_reg
    logic  out_valid_q;
    word_t out_data_q;
    logic  out_load;

    assign pop       = out_valid_q && out_ready_i;
    assign out_load  = !out_valid_q || pop;

    // An entry passes the slots by only when they are empty and the output is free.
    assign slot_pop  = out_load && !empty_q;
    assign slot_push = push && !(out_load && empty_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else if (out_load) begin
        out_valid_q <= !empty_q || push;
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_load) begin
        out_data_q <= empty_q ? word_t'(in_data_i) : head;
      end
    end

    assign out_valid_o = out_valid_q;
    assign out_data_o  = data_t'(out_data_q);

`ifndef SYNTHESIS
    slots_behind_output_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_q |-> out_valid_q);
`endif
  end else begin : gen_out_slots
    assign pop         = !empty_q && out_ready_i;
    assign slot_pop    = pop;
    assign slot_push   = push;
    assign out_valid_o = !empty_q;
    assign out_data_o  = data_t'(head);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (SlotCount < 1) begin : gen_depth_check
    $error("mo_rx_fifo needs at least one slot");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Occupancy
  // The bound is constant when the slot count plus one is a power of two.
  // verilator lint_off CMPCONST
  count_range_a :
  assert property (count_q <= FullCount);
  // verilator lint_on CMPCONST
  full_matches_count_a :
  assert property (full_q == (count_q == FullCount));
  empty_matches_count_a :
  assert property (empty_q == (count_q == '0));
  no_overflow_a :
  assert property (slot_push |-> !full_q);
  no_underflow_a :
  assert property (slot_pop |-> !empty_q);
  wr_one_hot_a :
  assert property ($onehot(wr_sel_q));
  rd_one_hot_a :
  assert property ($onehot(rd_sel_q));
  pointers_meet_a :
  assert property (empty_q || full_q |-> wr_sel_q == rd_sel_q);
  pointers_apart_a :
  assert property (!empty_q && !full_q |-> (wr_sel_q & rd_sel_q) == '0);
  // Handshakes
  out_stable_a :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  in_stable_a :
  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i));
`endif

endmodule
