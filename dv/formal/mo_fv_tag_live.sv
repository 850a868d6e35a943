// Proof harness for tag allocation against the live flags in recovery.
module mo_fv_tag_live
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,
    input glb_cfg_t glb_cfg_i,

    // Fetcher side
    input logic sqe_valid_i,
    input sqe_t sqe_i,

    // Readies of the receive and DMA tables
    input logic tables_ready_i,

    // Context reads
    input logic ctx_rd_valid_i,
    input tag_t ctx_rd_tag_i,

    // Recovery inputs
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

    // Completion writer side
    input logic retire_ready_i,
    input logic free_valid_i,
    input tag_t free_tag_i,

    // Task management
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

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  logic                             sqe_ready;
  logic                             alloc_valid;
  logic                             alloc_ready;
  logic                             alloc_fire;
  logic                             tm_alloc_ready;
  alloc_t                           alloc;
  // verilator lint_off UNUSEDSIGNAL
  logic                             ctx_rd_ready;
  logic                             ctx_rsp_valid;
  ctx_t                             ctx_rsp;
  logic                             tag_idle;
  logic            [   NumTags-1:0] answered;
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
  logic            [   NumTags-1:0] live;
  logic                             retire_valid;
  retire_t                          retire;

  assign alloc_ready = tm_alloc_ready && tables_ready_i;
  assign alloc_fire  = alloc_valid && alloc_ready;

  // UNITS
  mo_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .glb_cfg_i      (glb_cfg_i),
      .sqe_valid_i    (sqe_valid_i),
      .sqe_ready_o    (sqe_ready),
      .sqe_i          (sqe_i),
      .alloc_valid_o  (alloc_valid),
      .alloc_ready_i  (alloc_ready),
      .alloc_o        (alloc),
      .ctx_rd_valid_i (ctx_rd_valid_i),
      .ctx_rd_ready_o (ctx_rd_ready),
      .ctx_rd_tag_i   (ctx_rd_tag_i),
      .ctx_rsp_valid_o(ctx_rsp_valid),
      .ctx_rsp_o      (ctx_rsp),
      .free_valid_i   (free_valid_i),
      .free_tag_i     (free_tag_i),
      .idle_o         (tag_idle)
  );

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
      .alloc_ready_o     (tm_alloc_ready),
      .alloc_i           (alloc),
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

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // TASK MANAGEMENT INPUTS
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

  // TAKEN RETIRE RECORDS
  // The completion writer frees only a tag whose record it has taken and not
  // yet freed. That writer checks the same rule as tag_linked_once_a and free_held_a.
  logic [NumTags-1:0] taken_q;
  logic               retire_fire;

  assign retire_fire = retire_valid && retire_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (free_valid_i) begin
        taken_q[tag_idx_t'(free_tag_i)] <= 1'b0;
      end
      if (retire_fire) begin
        taken_q[tag_idx_t'(retire.tag)] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && free_valid_i) begin
      assume (32'(free_tag_i) < NumTags && taken_q[tag_idx_t'(free_tag_i)]);
    end
  end

  // PROPERTIES
  // Allocation only of a tag that is not live, and free only of a live one
  always_ff @(posedge clk_i) begin
    if (rst_ni && alloc_fire) begin
      alloc_not_live : assert (32'(alloc.tag) < NumTags && !live[tag_idx_t'(alloc.tag)]);
    end
    if (rst_ni && retire_valid) begin
      retire_live : assert (32'(retire.tag) < NumTags && live[tag_idx_t'(retire.tag)]);
    end
  end

  // COVERS
  // A tag handed out again after its free shows the property reaches reuse.
  logic [NumTags-1:0] freed_once_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_once_q <= '0;
    end else if (free_valid_i) begin
      freed_once_q[tag_idx_t'(free_tag_i)] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_alloc_reused : cover (alloc_fire && freed_once_q[tag_idx_t'(alloc.tag)]);
      cover_all_live : cover (live == '1);
    end
  end

endmodule
