// Tick prescaler and per-tag command timer with a one-tag-per-cycle sweeper.
module mo_tm_timer
  import mo_pkg::*;
#(
    parameter  int unsigned NumTags     = 256,
    localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [15:0] tick_cycles_i,
    input  logic [14:0] cmd_timeout_i,
    output logic        tick_o,

    // Timing starts at allocation or restart and stops at the answer
    input logic               arm_valid_i,
    input tag_t               arm_tag_i,
    input logic [NumTags-1:0] restart_i,
    input logic [NumTags-1:0] stop_i,

    output logic [NumTags-1:0] expire_o,     // one-hot
    output tag_t               expire_tag_o
);

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [15:0] stamp_t;

  // TICK
  logic   [15:0] prescale_q;
  logic          tick_q;
  stamp_t        now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      tick_q     <= 1'b0;
      now_q      <= '0;
    end else begin
      if (prescale_q >= tick_cycles_i - 16'd1) begin
        prescale_q <= '0;
        tick_q     <= 1'b1;
      end else begin
        prescale_q <= prescale_q + 16'd1;
        tick_q     <= 1'b0;
      end
      if (tick_q) begin
        now_q <= now_q + 16'd1;
      end
    end
  end

  // The oldest stamp that has not timed out yet is now_q - cmd_timeout_i - 1,
  // made a cycle ahead from the next value of now_q, which is kept ready in
  // now_plus_q. Both sums are formed from registers and the tick picks one
  // after the adders, so the tick's fan-out stays off the carry chain. A
  // change of the timeout reaches the compare a cycle late. The zero check is
  // registered with the limit, so both come from the same value. A limit made
  // from 0 passes every stamp older than one tick, and a fresh zero check
  // beside it would expire such a tag in the cycle the timeout is raised.
  stamp_t now_plus_q;
  stamp_t limit_stay;
  stamp_t limit_step;
  stamp_t limit_q;
  logic   timeout_on_q;

  assign limit_stay = now_q + ~{1'b0, cmd_timeout_i};
  assign limit_step = now_plus_q + ~{1'b0, cmd_timeout_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_plus_q   <= 16'd1;
      limit_q      <= '1;
      timeout_on_q <= 1'b0;
    end else begin
      if (tick_q) begin
        now_plus_q <= now_plus_q + 16'd1;
      end
      limit_q      <= tick_q ? limit_step : limit_stay;
      timeout_on_q <= cmd_timeout_i != '0;
    end
  end

  assign tick_o = tick_q;

  // SWEEP POSITION
  // The sweep moves every cycle, so the read and hit stages sit one and two
  // places behind it on the same one-hot ring and need no registers of their
  // own. Each tag checks its own bits against those positions, which keeps the
  // per-tag flags free of a 256-way select.
  localparam int unsigned NumCopies = (NumTags + 63) / 64;

  tag_idx_t               sweep_q;
  logic     [NumTags-1:0] sweep_hot_q;
  logic     [NumTags-1:0] sweep_hot_next;
  logic     [NumTags-1:0] read_hot;
  logic     [NumTags-1:0] hit_hot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= '0;
      sweep_hot_q <= NumTags'(1);
    end else begin
      sweep_q     <= (32'(sweep_q) == NumTags - 1) ? '0 : sweep_q + 1'b1;
      sweep_hot_q <= sweep_hot_next;
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_ring
    assign sweep_hot_next[t] = sweep_hot_q[(t+NumTags-1)%NumTags];
    assign read_hot[t] = sweep_hot_q[(t+1)%NumTags];
    assign hit_hot[t] = sweep_hot_q[(t+2)%NumTags];
  end

  // STAMPS
  // A tag whose age passes half the stamp range is marked aged by the sweep
  // and counts as expired from then on. A lap takes at most 256 ticks, so the
  // mark is set long before the 16-bit difference wraps.
  stamp_t                 stamp_q    [  NumTags];
  logic     [NumTags-1:0] armed_q;
  logic     [NumTags-1:0] aged_q;
  logic     [NumTags-1:0] write;
  logic     [NumTags-1:0] report;
  logic     [NumTags-1:0] busy;
  logic                   hit_valid_q[NumCopies];
  logic                   age_valid_q[NumCopies];
  tag_idx_t               hit_idx_q;

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    localparam int unsigned Copy = t / 64;

    assign write[t]  = (arm_valid_i && arm_tag_i == TagWidth'(t)) || restart_i[t];
    assign busy[t]   = restart_i[t] || stop_i[t];
    assign report[t] = hit_valid_q[Copy] && hit_hot[t] && !busy[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[t] <= 1'b0;
      end else if (write[t]) begin
        armed_q[t] <= 1'b1;
      end else if (stop_i[t] || report[t]) begin
        armed_q[t] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aged_q[t] <= 1'b0;
      end else if (write[t]) begin
        aged_q[t] <= 1'b0;
      end else if (age_valid_q[Copy] && hit_hot[t]) begin
        aged_q[t] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write[t]) begin
        stamp_q[t] <= now_q;
      end
    end
  end

  // SWEEPER
  // A restart while the old stamp is in the pipeline cancels that read, so a
  // restarted tag is never reported on its old stamp. Allocation needs no
  // cancel of its own, because a tag is only armed while it is stopped, and
  // leaving the arm decode out keeps the allocation inputs off the report.
  stamp_t   sweep_stamp;
  logic     sweep_aged;
  logic     sweep_valid;
  logic     read_busy;
  logic     read_valid_q;
  tag_idx_t read_idx_q;
  stamp_t   read_stamp_q;
  logic     read_aged_q;
  stamp_t   elapsed;
  // Only the top bit of the difference is read.
  // verilator lint_off UNUSEDSIGNAL
  stamp_t   past_limit;
  // verilator lint_on UNUSEDSIGNAL
  logic     over;

  always_comb begin
    sweep_stamp = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      sweep_stamp = sweep_stamp | (stamp_q[t] & {16{sweep_hot_q[t]}});
    end
  end

  assign sweep_aged  = |(aged_q & sweep_hot_q);
  assign sweep_valid = |(armed_q & sweep_hot_q & ~busy);
  assign read_busy   = |(read_hot & busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_idx_q   <= tag_idx_t'(NumTags - 1);
      hit_idx_q    <= tag_idx_t'((2 * NumTags - 2) % NumTags);
    end else begin
      read_valid_q <= sweep_valid;
      read_idx_q   <= sweep_q;
      hit_idx_q    <= read_idx_q;
    end
  end

  for (genvar c = 0; c < NumCopies; c++) begin : gen_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_valid_q[c] <= 1'b0;
        age_valid_q[c] <= 1'b0;
      end else begin
        hit_valid_q[c] <= read_valid_q && over && !read_busy;
        age_valid_q[c] <= read_valid_q && elapsed[15] && !(|(read_hot & restart_i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_stamp_q <= sweep_stamp;
    read_aged_q  <= sweep_aged;
  end

  // TIMEOUT COMPARE
  // The age is below 2^15 until the aged mark is set, so a clear top bit of
  // past_limit means the age passed the timeout, and a set top bit of the age
  // means the same. This leaves one subtract and no magnitude compare here.
  assign elapsed = now_q - read_stamp_q;
  assign past_limit = limit_q - read_stamp_q;
  assign over = timeout_on_q && (read_aged_q || !past_limit[15] || elapsed[15]);

  assign expire_o = report;
  assign expire_tag_o = TagWidth'(hit_idx_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); ring_onehot_a :
  assert property ($onehot(sweep_hot_q) && sweep_hot_q[sweep_q]);
  hit_position_a :
  assert property (hit_hot[hit_idx_q] && read_hot[read_idx_q]);
  report_onehot_a :
  assert property ($onehot0(report) && ((report & ~hit_hot) == '0));
  report_armed_a :
  assert property (report != '0 |-> armed_q[hit_idx_q]);
  report_once_a :
  assert property (report != '0 |=> !armed_q[$past(hit_idx_q)]);
  now_plus_a :
  assert property (now_plus_q == now_q + 16'd1);
  over_exact_a :
  assert property (read_valid_q && !read_aged_q && $stable(
      cmd_timeout_i
  ) |-> over == (cmd_timeout_i != '0 && elapsed > {1'b0, cmd_timeout_i}));
  over_past_a :
  assert property (read_valid_q && !read_aged_q |-> over == ($past(cmd_timeout_i) != '0
                   && elapsed > {1'b0, $past(cmd_timeout_i)}));
  copies_equal_a :
  assert property (hit_valid_q[NumCopies-1] == hit_valid_q[0]
                   && age_valid_q[NumCopies-1] == age_valid_q[0]);
  arm_range_a :
  assert property (arm_valid_i |-> 32'(arm_tag_i) < NumTags);
  arm_stopped_a :
  assert property (arm_valid_i |-> stop_i[tag_idx_t'(arm_tag_i)]);
  aged_in_time_a :
  assert property (read_valid_q && !read_aged_q |-> 32'(elapsed) < 32'h8000 + 2 * NumTags + 4);
`endif

endmodule
