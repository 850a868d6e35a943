module mo_cov_tag #(
    parameter int unsigned NumTags = 256
) (
    input logic              clk_i,
    input logic              rst_ni,
    input mo_pkg::glb_cfg_t  glb_cfg_i,
    input logic              sqe_valid_i,
    input logic              alloc_valid_i,
    input logic              alloc_ready_i,
    input logic              free_valid_i
);
  logic [8:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else live_q <= live_q + 9'(alloc_valid_i && alloc_ready_i) - 9'(free_valid_i);
  end

  // COVER POINTS
  tag_limit_1_waiting_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    glb_cfg_i.tag_limit == 1 && live_q == 9'd1 && sqe_valid_i);
  tag_all_live_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    glb_cfg_i.tag_limit == 9'(NumTags) && live_q == 9'(NumTags));
endmodule

module mo_cov_wrr #(
    parameter int unsigned NumQueues = 32
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable_i,
    input logic            [NumQueues-1:0] queue_enable_i,
    input mo_pkg::sq_cfg_t [NumQueues-1:0] sq_cfg_i,
    input mo_pkg::qptr_t   [NumQueues-1:0] sq_tail_i,
    input logic            [NumQueues-1:0] halted_i,
    input logic                             pick_i,
    input mo_pkg::qid_t                     pick_qid_i
);
  import mo_pkg::*;

  qptr_t [NumQueues-1:0] next_q;
  logic [NumQueues-1:0] work;
  logic picked_q;
  qid_t last_qid_q;
  logic last_weight_one;
  logic other_work;

  // Fetch position of each queue, moved at every pick. A disabled queue
  // starts again from slot 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= '0;
      picked_q   <= 1'b0;
      last_qid_q <= '0;
    end else begin
      for (int q = 0; q < int'(NumQueues); q++) begin
        if (!queue_enable_i[q]) next_q[q] <= '0;
        else if (pick_i && pick_qid_i == qid_t'(q))
          next_q[q] <= qptr_t'((32'(next_q[q]) + 1) % 32'(sq_cfg_i[q].size));
      end
      if (pick_i) begin
        picked_q   <= 1'b1;
        last_qid_q <= pick_qid_i;
      end
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    assign work[q] = enable_i && queue_enable_i[q] && !halted_i[q] && sq_tail_i[q] != next_q[q];
  end

  assign last_weight_one = sq_cfg_i[last_qid_q].weight == 8'd1;
  assign other_work = |(work & ~(NumQueues'(1) << pick_qid_i));

  // COVER POINTS
  wrr_weight_1_turn_passed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pick_i && picked_q && pick_qid_i != last_qid_q && last_weight_one && work[last_qid_q]);
  wrr_weight_255_turn_kept_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pick_i && picked_q && pick_qid_i == last_qid_q && sq_cfg_i[pick_qid_i].weight == 8'd255 && other_work);
endmodule

bind mo_tag mo_cov_tag #(
    .NumTags(Cfg.NumTags)
) u_cov_tag (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .glb_cfg_i    (glb_cfg_i),
    .sqe_valid_i  (sqe_valid_i),
    .alloc_valid_i(alloc_valid_o),
    .alloc_ready_i(alloc_ready_i),
    .free_valid_i (free_valid_i)
);

bind mo_sqf_wrr mo_cov_wrr #(
    .NumQueues(NumQueues)
) u_cov_wrr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .queue_enable_i(queue_enable_i),
    .sq_cfg_i      (sq_cfg_i),
    .sq_tail_i     (sq_tail_i),
    .halted_i      (halted_i),
    .pick_i        (pick_o),
    .pick_qid_i    (pick_qid_o)
);
