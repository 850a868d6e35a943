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

    output logic expire_valid_o,
    output tag_t expire_tag_o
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

  assign tick_o = tick_q;

  // STAMPS
  // A tag whose age passes half the stamp range is marked aged by the sweep
  // and counts as expired from then on. A lap takes at most 256 ticks, so the
  // mark is set long before the 16-bit difference wraps.
  stamp_t                 stamp_q     [NumTags];
  logic     [NumTags-1:0] armed_q;
  logic     [NumTags-1:0] aged_q;
  logic     [NumTags-1:0] write;
  logic                   report;
  tag_idx_t               report_idx;
  logic                   age_valid_q;
  tag_idx_t               hit_idx_q;

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    assign write[t] = (arm_valid_i && arm_tag_i == TagWidth'(t)) || restart_i[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[t] <= 1'b0;
      end else if (write[t]) begin
        armed_q[t] <= 1'b1;
      end else if (stop_i[t] || (report && report_idx == tag_idx_t'(t))) begin
        armed_q[t] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aged_q[t] <= 1'b0;
      end else if (write[t]) begin
        aged_q[t] <= 1'b0;
      end else if (age_valid_q && hit_idx_q == tag_idx_t'(t)) begin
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
  tag_idx_t sweep_q;
  logic     read_valid_q;
  tag_idx_t read_idx_q;
  stamp_t   read_stamp_q;
  logic     read_aged_q;
  logic     hit_valid_q;
  stamp_t   elapsed;
  logic     over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= '0;
      read_valid_q <= 1'b0;
      read_idx_q   <= '0;
      hit_valid_q  <= 1'b0;
      hit_idx_q    <= '0;
      age_valid_q  <= 1'b0;
    end else begin
      sweep_q      <= (32'(sweep_q) == NumTags - 1) ? '0 : sweep_q + 1'b1;
      read_valid_q <= armed_q[sweep_q] && !restart_i[sweep_q] && !stop_i[sweep_q];
      read_idx_q   <= sweep_q;
      hit_valid_q  <= read_valid_q && over && !restart_i[read_idx_q] && !stop_i[read_idx_q];
      hit_idx_q    <= read_idx_q;
      age_valid_q  <= read_valid_q && elapsed[15] && !restart_i[read_idx_q];
    end
  end

  always_ff @(posedge clk_i) begin
    read_stamp_q <= stamp_q[sweep_q];
    read_aged_q  <= aged_q[sweep_q];
  end

  assign elapsed = now_q - read_stamp_q;
  assign over = (cmd_timeout_i != '0) && (read_aged_q || elapsed > {1'b0, cmd_timeout_i});

  assign report = hit_valid_q && !restart_i[hit_idx_q] && !stop_i[hit_idx_q];
  assign report_idx = hit_idx_q;
  assign expire_valid_o = report;
  assign expire_tag_o = TagWidth'(hit_idx_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); report_armed_a :
  assert property (expire_valid_o |-> armed_q[hit_idx_q]);
  report_once_a :
  assert property (expire_valid_o |=> !armed_q[$past(hit_idx_q)]);
  arm_range_a :
  assert property (arm_valid_i |-> 32'(arm_tag_i) < NumTags);
  arm_stopped_a :
  assert property (arm_valid_i |-> stop_i[tag_idx_t'(arm_tag_i)]);
  aged_in_time_a :
  assert property (read_valid_q && !read_aged_q |-> 32'(elapsed) < 32'h8000 + 2 * NumTags + 4);
`endif

endmodule
