module mo_cov_coal #(
    parameter int unsigned NumQueues = 32,
    parameter int unsigned QueueIdxWidth = 5
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input mo_pkg::cq_cfg_t     [NumQueues-1:0] cq_cfg_i,
    input logic                [NumQueues-1:0] head_wr_i,
    input logic                                 post_valid_i,
    input logic            [QueueIdxWidth-1:0] post_queue_i,
    input logic                [NumQueues-1:0] irq_i
);
  localparam int unsigned MaxCount = 255;

  logic [NumQueues-1:0] irq_q;
  logic [NumQueues-1:0] rise;
  logic [NumQueues-1:0] by_count_one;
  logic [NumQueues-1:0] by_count_max;
  logic [NumQueues-1:0] by_timer;
  logic [15:0] posted_q[NumQueues];
  logic [15:0] posted[NumQueues];

  // Entries posted since the last head write, this cycle's post included
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    assign posted[q] = posted_q[q] + 16'(post_valid_i && post_queue_i == QueueIdxWidth'(q));
    assign rise[q] = irq_i[q] && !irq_q[q];
    assign by_count_one[q] = rise[q] && cq_cfg_i[q].coalesce_count == 8'd1 && posted[q] >= 16'd1;
    assign by_count_max[q] = rise[q] && cq_cfg_i[q].coalesce_count == 8'(MaxCount) && cq_cfg_i[q].coalesce_time == '0
                             && posted[q] >= 16'(MaxCount);
    assign by_timer[q] = rise[q] && cq_cfg_i[q].coalesce_time != '0 && posted[q] != '0
                         && posted[q] < 16'(cq_cfg_i[q].coalesce_count);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
      for (int q = 0; q < int'(NumQueues); q++) posted_q[q] <= '0;
    end else begin
      irq_q <= irq_i;
      for (int q = 0; q < int'(NumQueues); q++) posted_q[q] <= head_wr_i[q] ? '0 : posted[q];
    end
  end

  // COVER POINTS
  coalesce_count_1_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_count_one);
  coalesce_count_255_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_count_max);
  coalesce_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_timer);
endmodule

bind mo_cpl_coal mo_cov_coal #(
    .NumQueues(NumQueues),
    .QueueIdxWidth(QueueIdxWidth)
) u_cov_coal (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cq_cfg_i    (cq_cfg_i),
    .head_wr_i   (head_wr_i),
    .post_valid_i(post_valid_i),
    .post_queue_i(post_queue_i),
    .irq_i       (irq_o)
);
