// Error log FIFO with the error, loss and late traffic counters beside it.
module mo_regs_errlog
  import mo_pkg::*;
#(
    parameter int unsigned NumSrc = NumErrSrc + 1,
    parameter int unsigned Depth  = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic    [       NumSrc-1:0] err_valid_i,
    // The log entry has no room for the info field, which the sources keep for debug.
    // verilator lint_off UNUSEDSIGNAL
    input  err_ev_t [       NumSrc-1:0] err_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [              1:0] late_i,       // two sources, both may fire
    input  logic                        pop_i,
    output logic    [AxilDataWidth-1:0] log_word_o,
    output logic    [AxilDataWidth-1:0] err_count_o,
    output logic    [AxilDataWidth-1:0] err_lost_o,
    output logic    [AxilDataWidth-1:0] late_count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned RankWidth = $clog2(NumSrc + 1);
  localparam int unsigned SrcWidth = 3;

  typedef logic [AxilDataWidth-1:0] word_t;

  typedef struct packed {
    logic      tag_valid;
    tag_t      tag;
    err_code_e code;
  } event_t;

  typedef struct packed {
    logic [SrcWidth-1:0] source;
    event_t              event_fields;
  } entry_t;

  // CAPTURE
  logic   [   NumSrc-1:0] ev_valid_q;
  event_t                 ev_q       [  NumSrc];
  logic   [RankWidth-1:0] rank_q     [  NumSrc];
  logic   [RankWidth-1:0] total_q;
  logic   [RankWidth-1:0] rank       [NumSrc+1];

  // Each event's place among this cycle's events, in source order
  always_comb begin
    rank[0] = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      rank[s+1] = rank[s] + RankWidth'(err_valid_i[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= '0;
      total_q    <= '0;
    end else begin
      ev_valid_q <= err_valid_i;
      total_q    <= rank[NumSrc];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      ev_q[s].tag_valid <= err_i[s].tag_valid;
      ev_q[s].tag       <= err_i[s].tag;
      ev_q[s].code      <= err_i[s].code;
      rank_q[s]         <= rank[s];
    end
  end

  // LOG RING
  entry_t                  log_q                                          [Depth];
  logic   [  PtrWidth-1:0] wr_ptr_q;
  logic   [  PtrWidth-1:0] rd_ptr_q;
  logic   [CountWidth-1:0] count_q;
  logic                    pop;
  logic   [CountWidth-1:0] room_q;  // free slots before this cycle's read
  logic   [CountWidth-1:0] logged_held;
  logic   [CountWidth-1:0] logged_popped;
  logic   [CountWidth-1:0] logged;
  logic   [ RankWidth-1:0] lost;
  logic   [    NumSrc-1:0] keep;

  // The log holds entries (count_q is not zero). The flag is kept as its own
  // register so the pop does not wait on a compare of the count.
  logic                    filled_q;
  logic   [CountWidth-1:0] count_next;

  assign pop = pop_i && filled_q;
  assign count_next = count_q + logged - CountWidth'(pop);

  // A slot freed by this cycle's read is offered to this cycle's events. Both
  // outcomes of the read are worked out first and the read picks one, because
  // it arrives late from the register decode.
  assign logged_held = (CountWidth'(total_q) < room_q) ? CountWidth'(total_q) : room_q;
  assign logged_popped = (CountWidth'(total_q) <= room_q) ? CountWidth'(total_q) : room_q + 1'b1;
  assign logged = pop ? logged_popped : logged_held;
  assign lost = total_q - RankWidth'(logged);

  always_comb begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      keep[s] = ev_valid_q[s] && ((CountWidth'(rank_q[s]) < room_q) ||
                                  (pop && (CountWidth'(rank_q[s]) == room_q)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      filled_q <= 1'b0;
      room_q   <= CountWidth'(Depth);
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrWidth'(logged);
      rd_ptr_q <= rd_ptr_q + PtrWidth'(pop);
      count_q  <= count_next;
      filled_q <= count_next != '0;
      room_q   <= room_q - logged + CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (keep[s]) begin
        log_q[wr_ptr_q+PtrWidth'(rank_q[s])] <= '{source: SrcWidth'(s), event_fields: ev_q[s]};
      end
    end
  end

  assign log_word_o = filled_q ? {1'b1, (AxilDataWidth - 1)'(log_q[rd_ptr_q])} : '0;

  // COUNTERS
  // Each saturating counter adds to its low byte only. The upper part and its
  // successor are both held, so a carry out of the low byte picks one instead
  // of rippling through 32 bits. The successor and the full flag follow the
  // upper part a cycle later, which holds because a counter adds far less than
  // a byte in a cycle and two carries are never adjacent.
  localparam int unsigned NumCounters = 3;
  localparam int unsigned CountLowWidth = 8;
  localparam int unsigned CountHighWidth = AxilDataWidth - CountLowWidth;

  typedef enum int unsigned {
    CountErr  = 0,
    CountLost = 1,
    CountLate = 2
  } counter_e;

  logic [RankWidth-1:0] lost_q;
  logic [1:0] late_q;  // late_i registered, its count is one cycle behind
  logic [CountLowWidth-1:0] counter_add[NumCounters];
  logic [CountLowWidth-1:0] low_q[NumCounters];
  logic [CountHighWidth-1:0] high_q[NumCounters];
  logic [CountHighWidth-1:0] high_next_q[NumCounters];  // high_q + 1
  logic high_full_q[NumCounters];  // high_q is all ones
  word_t counter_value[NumCounters];
  word_t err_count_q;
  word_t err_lost_q;
  word_t late_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
      late_q <= '0;
    end else begin
      lost_q <= lost;
      late_q <= late_i;
    end
  end

  assign counter_add[CountErr]  = CountLowWidth'(total_q);
  assign counter_add[CountLost] = CountLowWidth'(lost_q);
  assign counter_add[CountLate] = CountLowWidth'(late_q[0]) + CountLowWidth'(late_q[1]);

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    logic [CountLowWidth:0] low_sum;
    logic                   carry;

    assign low_sum = {1'b0, low_q[c]} + {1'b0, counter_add[c]};
    assign carry   = low_sum[CountLowWidth];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[c]       <= '0;
        high_q[c]      <= '0;
        high_next_q[c] <= CountHighWidth'(1);
        high_full_q[c] <= 1'b0;
      end else begin
        high_next_q[c] <= high_q[c] + 1'b1;
        high_full_q[c] <= (high_q[c] == '1);
        if (carry && high_full_q[c]) begin
          low_q[c] <= '1;
        end else begin
          low_q[c] <= low_sum[CountLowWidth-1:0];
          if (carry) begin
            high_q[c] <= high_next_q[c];
          end
        end
      end
    end

    assign counter_value[c] = {high_q[c], low_q[c]};
  end

  assign err_count_q  = counter_value[CountErr];
  assign err_lost_q   = counter_value[CountLost];
  assign late_count_q = counter_value[CountLate];

  assign err_count_o  = err_count_q;
  assign err_lost_o   = err_lost_q;
  assign late_count_o = late_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == (1 << PtrWidth))
    else $fatal(1, "mo_regs_errlog needs a power-of-two depth");
    assert (NumSrc <= (1 << SrcWidth))
    else $fatal(1, "mo_regs_errlog source field too narrow");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); count_range_a :
  assert property (count_q <= CountWidth'(Depth));
  room_a :
  assert property (room_q == CountWidth'(Depth) - count_q);
  filled_a :
  assert property (filled_q == (count_q != '0));
  ring_pointers_a :
  assert property (wr_ptr_q == rd_ptr_q + PtrWidth'(count_q));
  nothing_dropped_with_room_a :
  assert property (CountWidth'(total_q) <= room_q |-> lost == '0);
  err_count_monotonic_a :
  assert property ($stable(err_count_q) || err_count_q > $past(err_count_q));

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter_checks
    logic [CountHighWidth-1:0] high_last_q;

    always_ff @(posedge clk_i) begin
      high_last_q <= high_q[c];
    end

    high_next_a :
    assert property (high_last_q == high_q[c] |-> high_next_q[c] == high_q[c] + 1'b1);
    high_full_a :
    assert property (high_last_q == high_q[c] |-> high_full_q[c] == (high_q[c] == '1));
    carry_apart_a :
    assert property (gen_counter[c].carry |=> !gen_counter[c].carry);
  end
`endif

endmodule
