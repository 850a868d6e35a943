// Interrupt coalescing by entry count and timer, one set per completion queue.
module mo_cpl_coal
  import mo_pkg::*;
#(
    parameter int unsigned NumQueues = 32,
    localparam int unsigned QueueIdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Base and size belong to the writer.
    // verilator lint_off UNUSEDSIGNAL
    input  cq_cfg_t [    NumQueues-1:0] cq_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [    NumQueues-1:0] head_wr_i,
    input  logic                        post_valid_i,
    input  logic    [QueueIdxWidth-1:0] post_queue_i,
    output logic    [    NumQueues-1:0] irq_o
);

  localparam int unsigned TickWidth = 4;  // TIMER counts units of 16 cycles
  localparam int unsigned ElapsedWidth = 16 + TickWidth;

  typedef logic [ElapsedWidth-1:0] elapsed_t;
  typedef logic [QueueIdxWidth-1:0] queue_idx_t;

  logic [NumQueues-1:0] pending;
  logic [NumQueues-1:0] count_reached;

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic     [7:0] posted_q;
    logic           timer_on_q;
    elapsed_t       elapsed_q;
    logic           pending_q;
    logic           post;
    logic           clear;
    logic           timer_expired;
    logic           pending_d;
    logic     [7:0] posted_base;

    assign post = post_valid_i && (post_queue_i == queue_idx_t'(q));
    assign clear = head_wr_i[q];

    assign count_reached[q] = (posted_q >= cq_cfg_i[q].coalesce_count);
    assign timer_expired = timer_on_q && (cq_cfg_i[q].coalesce_time != '0) &&
                           (elapsed_q >= {cq_cfg_i[q].coalesce_time, TickWidth'(0)});
    assign pending_d = cq_cfg_i[q].enable && !clear &&
                       (pending_q || count_reached[q] || timer_expired);
    assign posted_base = clear ? '0 : posted_q;

    // An entry acknowledged in the cycle of a head write counts after the clear.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        posted_q   <= '0;
        timer_on_q <= 1'b0;
        elapsed_q  <= '0;
        pending_q  <= 1'b0;
      end else begin
        pending_q <= pending_d;
        if (!cq_cfg_i[q].enable) begin
          posted_q   <= '0;
          timer_on_q <= 1'b0;
          elapsed_q  <= '0;
        end else begin
          if (post && (posted_base != '1)) begin
            posted_q <= posted_base + 1'b1;
          end else begin
            posted_q <= posted_base;
          end
          timer_on_q <= (timer_on_q && !clear) || post;
          if (clear || !timer_on_q) begin
            elapsed_q <= '0;
          end else if (elapsed_q != '1) begin
            elapsed_q <= elapsed_q + 1'b1;
          end
        end
      end
    end

    assign pending[q] = pending_q;
  end

  // Both inputs are flops, and the mask takes effect in the cycle its register changes.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      irq_o[q] = pending[q] && cq_cfg_i[q].irq_enable;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar q = 0; q < NumQueues; q++) begin : gen_checks
    clear_drops_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_wr_i[q] |=> !pending[q]);
    count_raises_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     cq_cfg_i[q].enable && !head_wr_i[q] && count_reached[q] |=> pending[q]);
    disabled_quiet_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !cq_cfg_i[q].enable |=> !pending[q]);
  end
`endif

endmodule
