// Proof harness for the retire picks of one tag in recovery.
module mo_fv_tm_retire
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    parameter int unsigned RetireDepth = 9,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag, held for the whole trace
    input logic [$clog2(Cfg.NumTags)-1:0] watch_i,

    input logic                        alloc_valid_i,
    input alloc_t                      alloc_i,
    input logic                        cmd_sent_valid_i,
    input tag_t                        cmd_sent_tag_i,
    input logic                        cmd_done_valid_i,
    input tag_t                        cmd_done_tag_i,
    input logic                        cmd_done_dropped_i,
    input logic                        answer_valid_i,
    input answer_t                     answer_i,
    input logic     [NumTagErrSrc-1:0] tag_err_valid_i,
    input tag_err_t [NumTagErrSrc-1:0] tag_err_i,
    input logic     [     NumTags-1:0] dma_busy_i,
    input logic     [     NumTags-1:0] grant_held_i,
    input logic                        retire_ready_i,
    input logic                        free_valid_i,
    input tag_t                        free_tag_i,

    // Task management
    input glb_cfg_t                          glb_cfg_i,
    input tm_slot_req_t [Cfg.NumTmSlots-1:0] tm_slot_req_i,
    input logic         [Cfg.NumTmSlots-1:0] tm_doorbell_i,
    input logic                              tm_resp_valid_i,
    input tm_resp_t                          tm_resp_i,
    input logic                              grant_lost_valid_i,
    input tag_t                              grant_lost_tag_i,
    input logic                              tm_req_ready_i,
    input logic                              tm_cpl_ready_i
);

  localparam int unsigned NumTmSlots = Cfg.NumTmSlots;
  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned WaitWidth = $clog2(RetireDepth + 2);

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  logic                             alloc_ready;
  logic                             alloc_fire;
  logic            [   NumTags-1:0] live;
  logic            [   NumTags-1:0] answered;
  // verilator lint_off UNUSEDSIGNAL
  logic            [   NumTags-1:0] aborting;
  logic            [   NumTags-1:0] rtt_block;
  logic            [   NumTags-1:0] cmd_drop;
  logic                             tm_req_valid;
  tm_req_t                          tm_req;
  logic                             cmd_hold;
  logic                             tm_cpl_valid;
  tm_cpl_t                          tm_cpl;
  logic                             fatal;
  logic                             tm_idle;
  logic                             late;
  logic                             err_valid;
  err_ev_t                          err;
  // verilator lint_on UNUSEDSIGNAL
  tm_slot_status_t [NumTmSlots-1:0] tm_status;
  logic                             retire_valid;
  retire_t                          retire;

  assign alloc_fire = alloc_valid_i && alloc_ready;

  mo_tm #(
      .Cfg(Cfg)
  ) u_tm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .glb_cfg_i         (glb_cfg_i),
      .tm_slot_req_i     (tm_slot_req_i),
      .tm_doorbell_i     (tm_doorbell_i),
      .tm_status_o       (tm_status),
      .alloc_valid_i     (alloc_fire),
      .alloc_ready_o     (alloc_ready),
      .alloc_i           (alloc_i),
      .cmd_sent_valid_i  (cmd_sent_valid_i),
      .cmd_sent_tag_i    (cmd_sent_tag_i),
      .cmd_done_valid_i  (cmd_done_valid_i),
      .cmd_done_tag_i    (cmd_done_tag_i),
      .cmd_done_dropped_i(cmd_done_dropped_i),
      .answer_valid_i    (answer_valid_i),
      .answer_i          (answer_i),
      .tag_err_valid_i   (tag_err_valid_i),
      .tag_err_i         (tag_err_i),
      .tm_resp_valid_i   (tm_resp_valid_i),
      .tm_resp_i         (tm_resp_i),
      .grant_lost_valid_i(grant_lost_valid_i),
      .grant_lost_tag_i  (grant_lost_tag_i),
      .dma_busy_i        (dma_busy_i),
      .grant_held_i      (grant_held_i),
      .live_o            (live),
      .answered_o        (answered),
      .aborting_o        (aborting),
      .rtt_block_o       (rtt_block),
      .cmd_drop_o        (cmd_drop),
      .tm_req_valid_o    (tm_req_valid),
      .tm_req_ready_i    (tm_req_ready_i),
      .tm_req_o          (tm_req),
      .cmd_hold_o        (cmd_hold),
      .tm_cpl_valid_o    (tm_cpl_valid),
      .tm_cpl_ready_i    (tm_cpl_ready_i),
      .tm_cpl_o          (tm_cpl),
      .fatal_o           (fatal),
      .idle_o            (tm_idle),
      .late_o            (late),
      .err_valid_o       (err_valid),
      .err_o             (err),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready_i),
      .retire_o          (retire),
      .free_valid_i      (free_valid_i),
      .free_tag_i        (free_tag_i)
  );

  // RESET AND WATCHED TAG
  logic     started_q = 1'b0;
  logic     out_of_reset_q;
  tag_idx_t watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
    end
  end

  // ENVIRONMENT
  mo_fv_tm_env #(
      .Cfg(Cfg)
  ) u_env (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .glb_cfg_i         (glb_cfg_i),
      .tm_slot_req_i     (tm_slot_req_i),
      .tm_doorbell_i     (tm_doorbell_i),
      .tm_status_i       (tm_status),
      .grant_lost_valid_i(grant_lost_valid_i),
      .grant_lost_tag_i  (grant_lost_tag_i)
  );

  // Allocation names a tag in range that is not live, as mo_fv_tag_live proves.
  // The completion writer takes every record from its second cycle out of reset
  // and frees only a tag whose record it took.
  logic [NumTags-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (free_valid_i) begin
        taken_q[tag_idx_t'(free_tag_i)] <= 1'b0;
      end
      if (retire_valid && retire_ready_i) begin
        taken_q[tag_idx_t'(retire.tag)] <= 1'b1;
      end
    end
  end

  // Once a tag is answered, its busy and grant bits may fall but never rise, because
  // the DMA takes no new payload and the receive parser issues no new grant for it.
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] held_q;

  always_ff @(posedge clk_i) begin
    busy_q <= dma_busy_i;
    held_q <= grant_held_i;
  end

  always_comb begin
    if (rst_ni && out_of_reset_q) begin
      assume (((dma_busy_i & ~busy_q) & answered) == '0);
      assume (((grant_held_i & ~held_q) & answered) == '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (alloc_valid_i) begin
        assume (32'(alloc_i.tag) < NumTags && !live[tag_idx_t'(alloc_i.tag)]);
      end
      if (free_valid_i) begin
        assume (32'(free_tag_i) < NumTags && taken_q[tag_idx_t'(free_tag_i)]);
      end
      if (out_of_reset_q) begin
        assume (retire_ready_i);
      end
    end
  end

  // WATCHED TAG STATE
  // The command is pending from a clean allocation until its done event, and the
  // tag counts as picked once its record is offered.
  logic                    watch_alloc;
  logic                    watch_retire;
  logic                    life_q;
  qid_t                    sq_id_q;
  cmd_id_t                 cmd_id_q;
  logic                    pending_q;
  logic                    picked_q;
  logic                    waiting;
  logic    [WaitWidth-1:0] wait_q;

  assign watch_alloc  = alloc_fire && alloc_i.tag == tag_t'(watch_q);
  assign watch_retire = retire_valid && retire_ready_i && retire.tag == tag_t'(watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_q <= 1'b0;
    end else if (watch_alloc) begin
      life_q <= 1'b1;
    end else if (free_valid_i && free_tag_i == tag_t'(watch_q)) begin
      life_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_alloc) begin
      sq_id_q  <= alloc_i.sq_id;
      cmd_id_q <= alloc_i.cmd_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      picked_q  <= 1'b0;
    end else if (watch_alloc) begin
      pending_q <= (alloc_i.error == ErrNone);
      picked_q  <= 1'b0;
    end else begin
      if (cmd_done_valid_i && cmd_done_tag_i == tag_t'(watch_q)) begin
        pending_q <= 1'b0;
      end
      if (retire_valid && retire.tag == tag_t'(watch_q)) begin
        picked_q <= 1'b1;
      end
    end
  end

  assign waiting = live[watch_q] && answered[watch_q] && !dma_busy_i[watch_q]
                && !grant_held_i[watch_q] && !pending_q && !picked_q
                && !(retire_valid && retire.tag == tag_t'(watch_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if (wait_q <= WaitWidth'(RetireDepth)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // The record is offered within RetireDepth cycles of the tag becoming ready.
      retire_in_depth : assert (wait_q < WaitWidth'(RetireDepth));
      // One record per allocation, taken with the DMA drained, naming its own command
      if (watch_retire) begin
        pick_once :
        assert (life_q && !picked_q && !dma_busy_i[watch_q]
                            && retire.sq_id == sq_id_q && retire.cmd_id == cmd_id_q);
      end
      if (life_q && picked_q) begin
        drained_until_free : assert (!dma_busy_i[watch_q]);
      end
      // The live flag follows allocation and free
      live_follows : assert (live[watch_q] == life_q);
    end
  end

  // COVERS
  logic free_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_seen_q <= 1'b0;
    end else if (free_valid_i && free_tag_i == tag_t'(watch_q)) begin
      free_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_long_wait : cover (wait_q == WaitWidth'(RetireDepth - 1));
      cover_second_pick : cover (watch_retire && free_seen_q);
      cover_all_ready :
      cover (waiting && (live & answered) == '1 && dma_busy_i == '0 && grant_held_i == '0);
    end
  end

endmodule
