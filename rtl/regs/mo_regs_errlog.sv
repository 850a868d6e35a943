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
    input  logic                        late_i,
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
  entry_t                  log_q    [Depth];
  logic   [  PtrWidth-1:0] wr_ptr_q;
  logic   [  PtrWidth-1:0] rd_ptr_q;
  logic   [CountWidth-1:0] count_q;
  logic                    pop;
  logic   [CountWidth-1:0] room;
  logic   [CountWidth-1:0] logged;
  logic   [ RankWidth-1:0] lost;
  logic   [    NumSrc-1:0] keep;

  assign pop = pop_i && (count_q != '0);

  // A slot freed by this cycle's read is offered to this cycle's events.
  assign room = CountWidth'(Depth) - count_q + CountWidth'(pop);
  assign logged = (CountWidth'(total_q) < room) ? CountWidth'(total_q) : room;
  assign lost = total_q - RankWidth'(logged);

  always_comb begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      keep[s] = ev_valid_q[s] && (CountWidth'(rank_q[s]) < room);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrWidth'(logged);
      rd_ptr_q <= rd_ptr_q + PtrWidth'(pop);
      count_q  <= count_q + logged - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (keep[s]) begin
        log_q[wr_ptr_q+PtrWidth'(rank_q[s])] <= '{source: SrcWidth'(s), event_fields: ev_q[s]};
      end
    end
  end

  assign log_word_o = (count_q != '0) ? {1'b1, (AxilDataWidth - 1)'(log_q[rd_ptr_q])} : '0;

  // COUNTERS
  word_t err_count_q;
  word_t err_lost_q;
  word_t late_count_q;
  logic [RankWidth-1:0] lost_q;
  logic [AxilDataWidth:0] err_count_sum;
  logic [AxilDataWidth:0] err_lost_sum;

  assign err_count_sum = {1'b0, err_count_q} + (AxilDataWidth + 1)'(total_q);
  assign err_lost_sum  = {1'b0, err_lost_q} + (AxilDataWidth + 1)'(lost_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_count_q  <= '0;
      err_lost_q   <= '0;
      late_count_q <= '0;
      lost_q       <= '0;
    end else begin
      lost_q      <= lost;
      err_count_q <= err_count_sum[AxilDataWidth] ? '1 : err_count_sum[AxilDataWidth-1:0];
      err_lost_q  <= err_lost_sum[AxilDataWidth] ? '1 : err_lost_sum[AxilDataWidth-1:0];
      if (late_i && (late_count_q != '1)) begin
        late_count_q <= late_count_q + 1'b1;
      end
    end
  end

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
  ring_pointers_a :
  assert property (wr_ptr_q == rd_ptr_q + PtrWidth'(count_q));
  nothing_dropped_with_room_a :
  assert property (CountWidth'(total_q) <= room |-> lost == '0);
  err_count_monotonic_a :
  assert property ($stable(err_count_q) || err_count_q > $past(err_count_q));
`endif

endmodule
