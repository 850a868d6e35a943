module mo_cov_cpl #(
    parameter int unsigned NumQueues = 32
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input mo_pkg::sq_cfg_t     [NumQueues-1:0] sq_cfg_i,
    input mo_pkg::cq_cfg_t     [NumQueues-1:0] cq_cfg_i,
    input mo_pkg::qptr_t       [NumQueues-1:0] cq_head_i,
    input mo_pkg::qptr_t       [NumQueues-1:0] cq_tail_i,
    input mo_pkg::qptr_t       [NumQueues-1:0] sq_head_i,
    input logic                                 tm_cpl_valid_i,
    input logic                                 tm_cpl_ready_i,
    input mo_pkg::tm_cpl_t                      tm_cpl_i
);
  import mo_pkg::*;

  localparam int unsigned SmallDepth = 2;
  localparam int unsigned LargeDepth = 4096;

  logic tm_fire;
  logic abort_task;
  logic clear_task_set;
  logic lu_reset;
  logic target_reset;
  logic query_task;
  logic known_function;
  logic complete;
  logic succeeded;
  logic failed;
  logic rejected;
  logic timed_out;
  logic device_lost;
  logic not_found;
  logic invalid;

  logic [NumQueues-1:0] cq_full;
  logic [NumQueues-1:0] cq_wrap_small;
  logic [NumQueues-1:0] cq_wrap_large;
  logic [NumQueues-1:0] sq_wrap_small;
  logic [NumQueues-1:0] sq_wrap_large;
  qptr_t [NumQueues-1:0] cq_tail_q;
  qptr_t [NumQueues-1:0] sq_head_q;
  logic [NumQueues-1:0] cq_on_q;
  logic [NumQueues-1:0] sq_on_q;

  // TASK MANAGEMENT ENTRIES
  assign tm_fire = tm_cpl_valid_i && tm_cpl_ready_i;
  assign abort_task = tm_cpl_i.func == TmAbortTask;
  assign clear_task_set = tm_cpl_i.func == TmClearTaskSet;
  assign lu_reset = tm_cpl_i.func == TmLuReset;
  assign target_reset = tm_cpl_i.func == TmTargetReset;
  assign query_task = tm_cpl_i.func == TmQueryTask;
  assign known_function = abort_task || clear_task_set || lu_reset || target_reset || query_task;
  assign complete = tm_cpl_i.response == TmFunctionComplete;
  assign succeeded = tm_cpl_i.response == TmFunctionSucceeded;
  assign failed = tm_cpl_i.response < RespRejected && !complete && !succeeded;
  assign rejected = tm_cpl_i.response == RespRejected;
  assign timed_out = tm_cpl_i.response == RespTimedOut;
  assign device_lost = tm_cpl_i.response == RespDeviceLost;
  assign not_found = tm_cpl_i.response == RespNotFound;
  assign invalid = tm_cpl_i.response == RespInvalid;

  // QUEUE STATE
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    assign cq_full[q] = cq_cfg_i[q].enable
                        && (32'(cq_tail_i[q]) + 1) % 32'(cq_cfg_i[q].size) == 32'(cq_head_i[q]);
    assign cq_wrap_small[q] = cq_on_q[q] && cq_cfg_i[q].enable && cq_tail_i[q] < cq_tail_q[q]
                              && cq_cfg_i[q].size == qsize_t'(SmallDepth);
    assign cq_wrap_large[q] = cq_on_q[q] && cq_cfg_i[q].enable && cq_tail_i[q] < cq_tail_q[q]
                              && cq_cfg_i[q].size == qsize_t'(LargeDepth);
    assign sq_wrap_small[q] = sq_on_q[q] && sq_cfg_i[q].enable && sq_head_i[q] < sq_head_q[q]
                              && sq_cfg_i[q].size == qsize_t'(SmallDepth);
    assign sq_wrap_large[q] = sq_on_q[q] && sq_cfg_i[q].enable && sq_head_i[q] < sq_head_q[q]
                              && sq_cfg_i[q].size == qsize_t'(LargeDepth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_tail_q <= '0;
      sq_head_q <= '0;
      cq_on_q   <= '0;
      sq_on_q   <= '0;
    end else begin
      cq_tail_q <= cq_tail_i;
      sq_head_q <= sq_head_i;
      for (int q = 0; q < int'(NumQueues); q++) begin
        cq_on_q[q] <= cq_cfg_i[q].enable;
        sq_on_q[q] <= sq_cfg_i[q].enable;
      end
    end
  end

  // COVER POINTS
  tm_abort_task_complete_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && complete);
  tm_abort_task_succeeded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && succeeded);
  tm_abort_task_failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && failed);
  tm_abort_task_not_found_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && not_found);
  tm_abort_task_rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && rejected);
  tm_abort_task_timed_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && timed_out);
  tm_abort_task_device_lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && abort_task && device_lost);

  tm_clear_task_set_complete_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && clear_task_set && complete);
  tm_clear_task_set_succeeded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && clear_task_set && succeeded);
  tm_clear_task_set_failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && clear_task_set && failed);
  tm_clear_task_set_rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && clear_task_set && rejected);
  tm_clear_task_set_timed_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && clear_task_set && timed_out);
  tm_clear_task_set_device_lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && clear_task_set && device_lost);

  tm_lu_reset_complete_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && lu_reset && complete);
  tm_lu_reset_succeeded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && lu_reset && succeeded);
  tm_lu_reset_failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && lu_reset && failed);
  tm_lu_reset_rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && lu_reset && rejected);
  tm_lu_reset_timed_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && lu_reset && timed_out);
  tm_lu_reset_device_lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && lu_reset && device_lost);

  tm_target_reset_complete_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && target_reset && complete);
  tm_target_reset_succeeded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && target_reset && succeeded);
  tm_target_reset_failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && target_reset && failed);
  tm_target_reset_rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && target_reset && rejected);
  tm_target_reset_timed_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && target_reset && timed_out);
  tm_target_reset_device_lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && target_reset && device_lost);

  tm_query_task_complete_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && complete);
  tm_query_task_succeeded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && succeeded);
  tm_query_task_failed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && failed);
  tm_query_task_not_found_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && not_found);
  tm_query_task_rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && rejected);
  tm_query_task_timed_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && timed_out);
  tm_query_task_device_lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && query_task && device_lost);

  tm_unknown_function_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tm_fire && !known_function && invalid);

  cq_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |cq_full);
  cq_depth_2_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |cq_wrap_small);
  cq_depth_4096_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |cq_wrap_large);
  sq_depth_2_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sq_wrap_small);
  sq_depth_4096_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |sq_wrap_large);
endmodule

bind mo_cpl mo_cov_cpl #(
    .NumQueues(Cfg.NumQueues)
) u_cov_cpl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sq_cfg_i      (sq_cfg_i),
    .cq_cfg_i      (cq_cfg_i),
    .cq_head_i     (cq_head_i),
    .cq_tail_i     (cq_tail_o),
    .sq_head_i     (sq_head_i),
    .tm_cpl_valid_i(tm_cpl_valid_i),
    .tm_cpl_ready_i(tm_cpl_ready_o),
    .tm_cpl_i      (tm_cpl_i)
);
