// Host transport engine top level: seven units on one clock.
module mo_ufshc
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    parameter type axi_req_t = mo_pkg::axi_req_t,
    parameter type axi_rsp_t = mo_pkg::axi_rsp_t,
    parameter type axil_req_t = mo_pkg::axil_req_t,
    parameter type axil_rsp_t = mo_pkg::axil_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Register map
    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    // Host memory
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // One interrupt per completion queue
    output logic [Cfg.NumQueues-1:0] irq_o,

    // Link transmit stream
    output logic [LinkDataWidth-1:0] link_tx_data_o,
    output logic [LinkKeepWidth-1:0] link_tx_keep_o,
    output logic                     link_tx_last_o,
    output logic                     link_tx_valid_o,
    input  logic                     link_tx_ready_i,

    // Link receive stream
    input  logic [LinkDataWidth-1:0] link_rx_data_i,
    input  logic [LinkKeepWidth-1:0] link_rx_keep_i,
    input  logic                     link_rx_last_i,
    input  logic                     link_rx_valid_i,
    output logic                     link_rx_ready_o,

    // Run signals to and from the link layer
    output logic link_run_o,
    input  logic link_run_i
);

  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumTmSlots = Cfg.NumTmSlots;
  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;

  // CONFIGURATION AND STATUS
  glb_cfg_t                           glb_cfg;
  sq_cfg_t         [   NumQueues-1:0] sq_cfg;
  cq_cfg_t         [   NumQueues-1:0] cq_cfg;
  qptr_t           [   NumQueues-1:0] sq_tail;
  qptr_t           [   NumQueues-1:0] sq_head;
  logic            [   NumQueues-1:0] sq_halted;
  qptr_t           [   NumQueues-1:0] cq_head;
  logic            [   NumQueues-1:0] cq_head_wr;
  qptr_t           [   NumQueues-1:0] cq_tail;
  logic                               sqf_idle;
  logic                               tag_idle;
  logic                               cpl_idle;
  logic                               rx_late;
  logic                               tm_late;
  logic                               tm_idle;
  logic                               fatal;
  logic                               event_irq;

  // ERROR EVENTS
  logic            [   NumErrSrc-1:0] err_valid;
  err_ev_t         [   NumErrSrc-1:0] err_ev;
  logic            [NumTagErrSrc-1:0] tag_err_valid;
  tag_err_t        [NumTagErrSrc-1:0] tag_err;
  logic                               tm_err_valid;
  err_ev_t                            tm_err;

  // DESCRIPTOR FETCH
  logic                               desc_rd_req_valid;
  logic                               desc_rd_req_ready;
  desc_rd_req_t                       desc_rd_req;
  logic                               desc_rd_rsp_valid;
  desc_rd_rsp_t                       desc_rd_rsp;
  logic                               sqe_valid;
  logic                               sqe_ready;
  sqe_t                               sqe;

  // ALLOCATION BROADCAST
  logic                               alloc_valid;
  logic                               alloc_ready;
  logic                               alloc_fire;
  logic                               rx_alloc_ready;
  logic                               dma_alloc_ready;
  logic                               tm_alloc_ready;
  alloc_t                             alloc;

  // CONTEXT READ
  logic                               ctx_rd_valid;
  logic                               ctx_rd_ready;
  tag_t                               ctx_rd_tag;
  logic                               ctx_rsp_valid;
  ctx_t                               ctx_rsp;

  // COMMAND PATH
  logic                               cmd_go_valid;
  logic                               cmd_go_ready;
  tag_t                               cmd_go_tag;
  logic                               cmd_sent_valid;
  tag_t                               cmd_sent_tag;
  logic                               cmd_done_valid;
  tag_t                               cmd_done_tag;
  logic                               cmd_done_dropped;
  logic                               qry_grant_valid;
  logic                               qry_grant_ready;
  grant_t                             qry_grant;
  logic            [QryOpenSlots-1:0] qry_open;
  tag_t            [QryOpenSlots-1:0] qry_open_tag;
  logic                               tx_answer_valid;
  answer_t                            tx_answer;

  // RECEIVE PATH
  logic                               grant_valid;
  logic                               grant_ready;
  grant_t                             grant;
  logic                               grant_done_valid;
  tag_t                               grant_done_tag;
  logic            [     NumTags-1:0] grant_held;
  logic                               grant_lost_valid;
  tag_t                               grant_lost_tag;
  logic                               din_hdr_valid;
  logic                               din_hdr_ready;
  din_hdr_t                           din_hdr;
  logic                               din_beat_valid;
  logic                               din_beat_ready;
  link_beat_t                         din_beat;
  logic                               answer_valid;
  answer_t                            answer;
  logic                               rx_answer_valid;
  answer_t                            rx_answer;
  logic                               tm_resp_valid;
  tm_resp_t                           tm_resp;

  // DATA OUT PATH
  logic                               dout_rd_valid;
  logic                               dout_rd_ready;
  dout_rd_req_t                       dout_rd;
  logic                               dout_data_valid;
  dout_rd_data_t                      dout_data;
  logic                               dout_seg_valid;
  logic                               dout_seg_ready;
  dout_seg_t                          dout_seg;
  logic                               dout_beat_valid;
  logic                               dout_beat_ready;
  dout_beat_t                         dout_beat;

  // TAG LIFECYCLE
  logic            [     NumTags-1:0] tag_live;
  logic            [     NumTags-1:0] tag_answered;
  logic            [     NumTags-1:0] tag_aborting;
  logic            [     NumTags-1:0] tag_rtt_block;
  logic            [     NumTags-1:0] tag_cmd_drop;
  logic            [     NumTags-1:0] dma_busy;
  logic                               retire_valid;
  logic                               retire_ready;
  retire_t                            retire;
  logic                               free_valid;
  tag_t                               free_tag;

  // TASK MANAGEMENT
  tm_slot_req_t    [  NumTmSlots-1:0] tm_slot_req;
  logic            [  NumTmSlots-1:0] tm_doorbell;
  tm_slot_status_t [  NumTmSlots-1:0] tm_status;
  logic                               tm_req_valid;
  logic                               tm_req_ready;
  tm_req_t                            tm_req;
  logic                               cmd_hold;
  logic                               tm_cpl_valid;
  logic                               tm_cpl_ready;
  tm_cpl_t                            tm_cpl;

  // COMPLETION WRITES
  logic                               cpl_wr_valid;
  logic                               cpl_wr_ready;
  cpl_wr_req_t                        cpl_wr;
  logic                               cpl_ack_valid;
  logic                               cpl_ack_err;

  // LINK RUN
  // The link layer's run output is registered once here and serves both streams.
  logic                               link_run_q;
  logic                               run_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_run_q <= 1'b0;
      run_out_q  <= 1'b0;
    end else begin
      link_run_q <= link_run_i;
      run_out_q  <= 1'b1;
    end
  end

  assign link_run_o   = run_out_q;

  // Every per-tag table takes the record in the same cycle
  assign alloc_ready  = rx_alloc_ready & dma_alloc_ready & tm_alloc_ready;
  assign alloc_fire   = alloc_valid & alloc_ready;

  // The transmit builder answers a Query write it could not send, in a cycle
  // without a device answer.
  assign answer_valid = rx_answer_valid | tx_answer_valid;
  assign answer       = rx_answer_valid ? rx_answer : tx_answer;

  // REGISTERS AND DOORBELLS
  mo_regs #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axil_req_i(axil_req_i),
      .axil_rsp_o(axil_rsp_o),
      .glb_cfg_o(glb_cfg),
      .sq_cfg_o(sq_cfg),
      .cq_cfg_o(cq_cfg),
      .sq_tail_o(sq_tail),
      .cq_head_o(cq_head),
      .cq_head_wr_o(cq_head_wr),
      .sq_head_i(sq_head),
      .sq_halted_i(sq_halted),
      .cq_tail_i(cq_tail),
      .sqf_idle_i(sqf_idle),
      .tag_idle_i(tag_idle),
      .cpl_idle_i(cpl_idle),
      .tm_idle_i(tm_idle),
      .fatal_i(fatal),
      .late_i({tm_late, rx_late}),
      .err_valid_i(err_valid),
      .err_i(err_ev),
      .tm_err_valid_i(tm_err_valid),
      .tm_err_i(tm_err),
      .tm_slot_req_o(tm_slot_req),
      .tm_doorbell_o(tm_doorbell),
      .tm_status_i(tm_status),
      .event_irq_o(event_irq)
  );

  // SUBMISSION FETCHER
  mo_sqf #(
      .Cfg(Cfg)
  ) u_sqf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .glb_cfg_i(glb_cfg),
      .fatal_i(fatal),
      .sq_cfg_i(sq_cfg),
      .sq_tail_i(sq_tail),
      .sq_head_o(sq_head),
      .sq_halted_o(sq_halted),
      .desc_rd_req_valid_o(desc_rd_req_valid),
      .desc_rd_req_ready_i(desc_rd_req_ready),
      .desc_rd_req_o(desc_rd_req),
      .desc_rd_rsp_valid_i(desc_rd_rsp_valid),
      .desc_rd_rsp_i(desc_rd_rsp),
      .sqe_valid_o(sqe_valid),
      .sqe_ready_i(sqe_ready),
      .sqe_o(sqe),
      .idle_o(sqf_idle),
      .err_valid_o(err_valid[ErrSrcSqf]),
      .err_o(err_ev[ErrSrcSqf])
  );

  // TAG ALLOCATOR AND CONTEXT SRAM
  mo_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .glb_cfg_i(glb_cfg),
      .sqe_valid_i(sqe_valid),
      .sqe_ready_o(sqe_ready),
      .sqe_i(sqe),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready),
      .alloc_o(alloc),
      .ctx_rd_valid_i(ctx_rd_valid),
      .ctx_rd_ready_o(ctx_rd_ready),
      .ctx_rd_tag_i(ctx_rd_tag),
      .ctx_rsp_valid_o(ctx_rsp_valid),
      .ctx_rsp_o(ctx_rsp),
      .free_valid_i(free_valid),
      .free_tag_i(free_tag),
      .idle_o(tag_idle)
  );

  // TRANSMIT BUILDER
  mo_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_go_valid_i(cmd_go_valid),
      .cmd_go_ready_o(cmd_go_ready),
      .cmd_go_tag_i(cmd_go_tag),
      .ctx_rd_valid_o(ctx_rd_valid),
      .ctx_rd_ready_i(ctx_rd_ready),
      .ctx_rd_tag_o(ctx_rd_tag),
      .ctx_rsp_valid_i(ctx_rsp_valid),
      .ctx_rsp_i(ctx_rsp),
      .dout_seg_valid_i(dout_seg_valid),
      .dout_seg_ready_o(dout_seg_ready),
      .dout_seg_i(dout_seg),
      .dout_beat_valid_i(dout_beat_valid),
      .dout_beat_ready_o(dout_beat_ready),
      .dout_beat_i(dout_beat),
      .tm_req_valid_i(tm_req_valid),
      .tm_req_ready_o(tm_req_ready),
      .tm_req_i(tm_req),
      .cmd_hold_i(cmd_hold),
      .cmd_drop_i(tag_cmd_drop),
      .answered_i(tag_answered),
      .cmd_sent_valid_o(cmd_sent_valid),
      .cmd_sent_tag_o(cmd_sent_tag),
      .cmd_done_valid_o(cmd_done_valid),
      .cmd_done_tag_o(cmd_done_tag),
      .cmd_done_dropped_o(cmd_done_dropped),
      .qry_grant_valid_o(qry_grant_valid),
      .qry_grant_ready_i(qry_grant_ready),
      .qry_grant_o(qry_grant),
      .qry_open_o(qry_open),
      .qry_open_tag_o(qry_open_tag),
      .answer_valid_o(tx_answer_valid),
      .answer_ready_i(!rx_answer_valid),
      .answer_o(tx_answer),
      .link_tx_data_o(link_tx_data_o),
      .link_tx_keep_o(link_tx_keep_o),
      .link_tx_last_o(link_tx_last_o),
      .link_tx_valid_o(link_tx_valid_o),
      .link_tx_ready_i(link_tx_ready_i),
      .run_i(link_run_q)
  );

  // RECEIVE PARSER
  mo_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .glb_cfg_i(glb_cfg),
      .link_rx_data_i(link_rx_data_i),
      .link_rx_keep_i(link_rx_keep_i),
      .link_rx_last_i(link_rx_last_i),
      .link_rx_valid_i(link_rx_valid_i),
      .link_rx_ready_o(link_rx_ready_o),
      .run_i(link_run_q),
      .alloc_valid_i(alloc_fire),
      .alloc_ready_o(rx_alloc_ready),
      .alloc_i(alloc),
      .live_i(tag_live),
      .answered_i(tag_answered),
      .rtt_block_i(tag_rtt_block),
      .grant_valid_o(grant_valid),
      .grant_ready_i(grant_ready),
      .grant_o(grant),
      .grant_done_valid_i(grant_done_valid),
      .grant_done_tag_i(grant_done_tag),
      .grant_held_o(grant_held),
      .din_hdr_valid_o(din_hdr_valid),
      .din_hdr_ready_i(din_hdr_ready),
      .din_hdr_o(din_hdr),
      .din_beat_valid_o(din_beat_valid),
      .din_beat_ready_i(din_beat_ready),
      .din_beat_o(din_beat),
      .answer_valid_o(rx_answer_valid),
      .answer_o(rx_answer),
      .tm_resp_valid_o(tm_resp_valid),
      .tm_resp_o(tm_resp),
      .tag_err_valid_o(tag_err_valid[TagErrSrcRx]),
      .tag_err_o(tag_err[TagErrSrcRx]),
      .late_o(rx_late),
      .err_valid_o(err_valid[ErrSrcRx]),
      .err_o(err_ev[ErrSrcRx])
  );

  // SCATTER-GATHER DMA
  mo_dma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .alloc_valid_i(alloc_fire),
      .alloc_ready_o(dma_alloc_ready),
      .alloc_i(alloc),
      .fatal_i(fatal),
      .desc_rd_req_valid_i(desc_rd_req_valid),
      .desc_rd_req_ready_o(desc_rd_req_ready),
      .desc_rd_req_i(desc_rd_req),
      .desc_rd_rsp_valid_o(desc_rd_rsp_valid),
      .desc_rd_rsp_o(desc_rd_rsp),
      .cmd_go_valid_o(cmd_go_valid),
      .cmd_go_ready_i(cmd_go_ready),
      .cmd_go_tag_o(cmd_go_tag),
      .din_hdr_valid_i(din_hdr_valid),
      .din_hdr_ready_o(din_hdr_ready),
      .din_hdr_i(din_hdr),
      .din_beat_valid_i(din_beat_valid),
      .din_beat_ready_o(din_beat_ready),
      .din_beat_i(din_beat),
      .dout_rd_valid_i(dout_rd_valid),
      .dout_rd_ready_o(dout_rd_ready),
      .dout_rd_i(dout_rd),
      .dout_data_valid_o(dout_data_valid),
      .dout_data_o(dout_data),
      .cpl_wr_valid_i(cpl_wr_valid),
      .cpl_wr_ready_o(cpl_wr_ready),
      .cpl_wr_i(cpl_wr),
      .cpl_ack_valid_o(cpl_ack_valid),
      .cpl_ack_err_o(cpl_ack_err),
      .answered_i(tag_answered),
      .grant_held_i(grant_held),
      .qry_open_i(qry_open),
      .qry_open_tag_i(qry_open_tag),
      .busy_o(dma_busy),
      .tag_err_valid_o(tag_err_valid[TagErrSrcDma]),
      .tag_err_o(tag_err[TagErrSrcDma]),
      .err_valid_o(err_valid[ErrSrcDma]),
      .err_o(err_ev[ErrSrcDma])
  );

  // RTT WRITE ENGINE
  mo_rtt #(
      .Cfg(Cfg)
  ) u_rtt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .glb_cfg_i(glb_cfg),
      .grant_valid_i(grant_valid),
      .grant_ready_o(grant_ready),
      .grant_i(grant),
      .grant_done_valid_o(grant_done_valid),
      .grant_done_tag_o(grant_done_tag),
      .grant_lost_valid_o(grant_lost_valid),
      .grant_lost_tag_o(grant_lost_tag),
      .qry_grant_valid_i(qry_grant_valid),
      .qry_grant_ready_o(qry_grant_ready),
      .qry_grant_i(qry_grant),
      .answered_i(tag_answered),
      .aborting_i(tag_aborting),
      .dout_rd_valid_o(dout_rd_valid),
      .dout_rd_ready_i(dout_rd_ready),
      .dout_rd_o(dout_rd),
      .dout_data_valid_i(dout_data_valid),
      .dout_data_i(dout_data),
      .dout_seg_valid_o(dout_seg_valid),
      .dout_seg_ready_i(dout_seg_ready),
      .dout_seg_o(dout_seg),
      .dout_beat_valid_o(dout_beat_valid),
      .dout_beat_ready_i(dout_beat_ready),
      .dout_beat_o(dout_beat),
      .tag_err_valid_o(tag_err_valid[TagErrSrcRtt]),
      .tag_err_o(tag_err[TagErrSrcRtt]),
      .err_valid_o(err_valid[ErrSrcRtt]),
      .err_o(err_ev[ErrSrcRtt])
  );

  // TASK MANAGEMENT AND RECOVERY
  mo_tm #(
      .Cfg(Cfg)
  ) u_tm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .glb_cfg_i(glb_cfg),
      .tm_slot_req_i(tm_slot_req),
      .tm_doorbell_i(tm_doorbell),
      .tm_status_o(tm_status),
      .alloc_valid_i(alloc_fire),
      .alloc_ready_o(tm_alloc_ready),
      .alloc_i(alloc),
      .cmd_sent_valid_i(cmd_sent_valid),
      .cmd_sent_tag_i(cmd_sent_tag),
      .cmd_done_valid_i(cmd_done_valid),
      .cmd_done_tag_i(cmd_done_tag),
      .cmd_done_dropped_i(cmd_done_dropped),
      .answer_valid_i(answer_valid),
      .answer_i(answer),
      .tm_resp_valid_i(tm_resp_valid),
      .tm_resp_i(tm_resp),
      .grant_lost_valid_i(grant_lost_valid),
      .grant_lost_tag_i(grant_lost_tag),
      .tag_err_valid_i(tag_err_valid),
      .tag_err_i(tag_err),
      .dma_busy_i(dma_busy),
      .grant_held_i(grant_held),
      .live_o(tag_live),
      .answered_o(tag_answered),
      .aborting_o(tag_aborting),
      .rtt_block_o(tag_rtt_block),
      .cmd_drop_o(tag_cmd_drop),
      .tm_req_valid_o(tm_req_valid),
      .tm_req_ready_i(tm_req_ready),
      .tm_req_o(tm_req),
      .cmd_hold_o(cmd_hold),
      .tm_cpl_valid_o(tm_cpl_valid),
      .tm_cpl_ready_i(tm_cpl_ready),
      .tm_cpl_o(tm_cpl),
      .fatal_o(fatal),
      .idle_o(tm_idle),
      .late_o(tm_late),
      .err_valid_o(tm_err_valid),
      .err_o(tm_err),
      .retire_valid_o(retire_valid),
      .retire_ready_i(retire_ready),
      .retire_o(retire),
      .free_valid_i(free_valid),
      .free_tag_i(free_tag)
  );

  // COMPLETION WRITER
  mo_cpl #(
      .Cfg(Cfg)
  ) u_cpl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .glb_cfg_i(glb_cfg),
      .sq_cfg_i(sq_cfg),
      .cq_cfg_i(cq_cfg),
      .cq_head_i(cq_head),
      .cq_head_wr_i(cq_head_wr),
      .sq_head_i(sq_head),
      .answer_valid_i(answer_valid),
      .answer_i(answer),
      .retire_valid_i(retire_valid),
      .retire_ready_o(retire_ready),
      .retire_i(retire),
      .tm_cpl_valid_i(tm_cpl_valid),
      .tm_cpl_ready_o(tm_cpl_ready),
      .tm_cpl_i(tm_cpl),
      .event_irq_i(event_irq),
      .cpl_wr_valid_o(cpl_wr_valid),
      .cpl_wr_ready_i(cpl_wr_ready),
      .cpl_wr_o(cpl_wr),
      .cpl_ack_valid_i(cpl_ack_valid),
      .cpl_ack_err_i(cpl_ack_err),
      .free_valid_o(free_valid),
      .free_tag_o(free_tag),
      .cq_tail_o(cq_tail),
      .irq_o(irq_o),
      .idle_o(cpl_idle),
      .err_valid_o(err_valid[ErrSrcCpl]),
      .err_o(err_ev[ErrSrcCpl])
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  alloc_no_drop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid && !alloc_ready |=> alloc_valid && $stable(
      alloc
  ))
  else $error("allocation record changed while stalled");
  free_live_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> tag_live[free_tag[TagIdxWidth-1:0]])
  else $error("tag freed while not live");
  run_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> link_run_o)
  else $error("link run output low after the first cycle out of reset");
`endif

endmodule
