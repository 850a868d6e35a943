// Scatter-gather DMA: AXI manager for data, lists, descriptors and completion entries.
module mo_dma
  import mo_pkg::*;
  import mo_dma_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    parameter type axi_req_t = mo_pkg::axi_req_t,
    parameter type axi_rsp_t = mo_pkg::axi_rsp_t,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Host memory
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Allocation, already fired at the top level
    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    input  alloc_t alloc_i,

    // Device lost
    input logic fatal_i,

    // Descriptor reads
    input  logic         desc_rd_req_valid_i,
    output logic         desc_rd_req_ready_o,
    input  desc_rd_req_t desc_rd_req_i,
    output logic         desc_rd_rsp_valid_o,
    output desc_rd_rsp_t desc_rd_rsp_o,

    // Command release
    output logic cmd_go_valid_o,
    input  logic cmd_go_ready_i,
    output tag_t cmd_go_tag_o,

    // Data In and response buffer
    input  logic       din_hdr_valid_i,
    output logic       din_hdr_ready_o,
    input  din_hdr_t   din_hdr_i,
    input  logic       din_beat_valid_i,
    output logic       din_beat_ready_o,
    input  link_beat_t din_beat_i,

    // Data Out
    input  logic          dout_rd_valid_i,
    output logic          dout_rd_ready_o,
    input  dout_rd_req_t  dout_rd_i,
    output logic          dout_data_valid_o,
    output dout_rd_data_t dout_data_o,

    // Completion entries
    input  logic        cpl_wr_valid_i,
    output logic        cpl_wr_ready_o,
    input  cpl_wr_req_t cpl_wr_i,
    output logic        cpl_ack_valid_o,
    output logic        cpl_ack_err_o,

    // Tag state and errors
    // The answered flags are read by assertions alone.
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [NumTags-1:0] answered_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [NumTags-1:0] grant_held_i,
    input  logic     [QryOpenSlots-1:0] qry_open_i,
    input  tag_t     [QryOpenSlots-1:0] qry_open_tag_i,
    output logic     [NumTags-1:0] busy_o,
    output logic                   tag_err_valid_o,
    output tag_err_t               tag_err_o,
    output logic                   err_valid_o,
    output err_ev_t                err_o
);

  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned CacheAddrWidth = TagIdxWidth + SlotIdxWidth;
  localparam int unsigned BusyWidth = 6;
  localparam int unsigned PortDin = 0;
  localparam int unsigned PortDout = 1;
  localparam int unsigned ErrDinCursor = 0;
  localparam int unsigned ErrDoutCursor = 1;
  localparam int unsigned ErrList = 2;
  localparam int unsigned ErrWrite = 3;
  localparam int unsigned ErrRead = 4;
  localparam int unsigned NumErr = 5;

  // AXI CHANNELS
  axi_ax_t ar;
  logic    ar_valid;
  axi_ax_t aw;
  logic    aw_valid;
  axi_w_t  w;
  logic    w_valid;
  logic    r_ready;
  logic    b_ready;

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  // TAG STATE
  logic        [NumTags-1:0]                     dead_q;
  logic        [NumTags-1:0]                     axi_dead_q;  // AXI error, response buffer dropped
  logic        [NumTags-1:0]                     reported_q;
  logic        [NumTags-1:0][   CacheGroups-1:0] group_valid;
  logic        [NumTags-1:0]                     list_pending;

  // INTERNAL CHANNELS
  logic                                          list_req_valid;
  logic                                          list_req_ready;
  list_rd_t                                      list_req;
  logic                                          list_beat_valid;
  list_beat_t                                    list_beat;
  logic                                          list_done_valid;
  list_done_t                                    list_done;
  logic                                          data_req_valid;
  logic                                          data_req_ready;
  data_rd_t                                      data_req;
  logic                                          data_beat_valid;
  data_beat_t                                    data_beat;
  logic                                          burst_valid;
  logic                                          burst_ready;
  data_wr_t                                      burst;
  logic                                          wbeat_valid;
  logic                                          wbeat_ready;
  wr_beat_t                                      wbeat;
  logic                                          wr_done_valid;
  tag_t                                          wr_done_tag;

  logic        [        1:0]                     rel_valid;
  logic        [        1:0]                     rel_ready;
  tag_t        [        1:0]                     rel_tag;
  logic        [        1:0]                     rel_group;
  logic        [        1:0]                     ent_req;
  logic        [        1:0]                     ent_gnt;
  logic        [        1:0][CacheAddrWidth-1:0] ent_addr;
  entry_t                                        ent_data;

  logic                                          din_creq_valid;
  logic                                          din_creq_ready;
  cursor_req_t                                   din_creq;
  logic                                          din_chunk_valid;
  logic                                          din_chunk_ready;
  chunk_t                                        din_chunk;
  logic                                          din_made_valid;
  tag_t                                          din_made_tag;
  logic                                          din_done_valid;
  tag_t                                          din_done_tag;
  logic                                          din_cut;
  len_t                                          din_cut_left;
  logic                                          din_skip_valid;
  logic        [NumTags-1:0]                     din_walk;
  tag_t                                          din_skip_tag;
  logic                                          dout_creq_valid;
  logic                                          dout_creq_ready;
  cursor_req_t                                   dout_creq;
  // Data Out keeps no busy count, because the RTT engine holds its grant.
  // verilator lint_off UNUSEDSIGNAL
  logic                                          dout_made_valid;
  tag_t                                          dout_made_tag;
  logic                                          dout_done_valid;
  tag_t                                          dout_done_tag;
  logic        [NumTags-1:0]                     dout_walk;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          dout_chunk_valid;
  logic                                          dout_chunk_ready;
  chunk_t                                        dout_chunk;

  logic        [ NumErr-1:0]                     err_req;
  logic        [ NumErr-1:0]                     err_gnt;
  dma_err_t    [ NumErr-1:0]                     err_src;
  logic        [ NumErr-1:0]                     dead_set;
  tag_t        [ NumErr-1:0]                     dead_tag;

  // AXI READS
  mo_dma_axi_rd u_axi_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .desc_req_valid_i (desc_rd_req_valid_i),
      .desc_req_ready_o (desc_rd_req_ready_o),
      .desc_req_i       (desc_rd_req_i),
      .desc_rsp_valid_o (desc_rd_rsp_valid_o),
      .desc_rsp_o       (desc_rd_rsp_o),
      .list_req_valid_i (list_req_valid),
      .list_req_ready_o (list_req_ready),
      .list_req_i       (list_req),
      .list_beat_valid_o(list_beat_valid),
      .list_beat_o      (list_beat),
      .list_done_valid_o(list_done_valid),
      .list_done_o      (list_done),
      .data_req_valid_i (data_req_valid),
      .data_req_ready_o (data_req_ready),
      .data_req_i       (data_req),
      .data_beat_valid_o(data_beat_valid),
      .data_beat_o      (data_beat),
      .err_valid_o      (err_req[ErrList]),
      .err_ready_i      (err_gnt[ErrList]),
      .err_o            (err_src[ErrList]),
      .ar_o             (ar),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (axi_rsp_i.ar_ready),
      .r_i              (axi_rsp_i.r),
      .r_valid_i        (axi_rsp_i.r_valid),
      .r_ready_o        (r_ready)
  );

  // A list beat with an error stops the tag's data at once.
  assign dead_set[ErrList] = list_beat_valid && list_beat.err;
  assign dead_tag[ErrList] = list_beat.tag;

  // AXI WRITES
  mo_dma_axi_wr u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid),
      .burst_ready_o  (burst_ready),
      .burst_i        (burst),
      .beat_valid_i   (wbeat_valid),
      .beat_ready_o   (wbeat_ready),
      .beat_i         (wbeat),
      .cpl_wr_valid_i (cpl_wr_valid_i),
      .cpl_wr_ready_o (cpl_wr_ready_o),
      .cpl_wr_i       (cpl_wr_i),
      .cpl_ack_valid_o(cpl_ack_valid_o),
      .cpl_ack_err_o  (cpl_ack_err_o),
      .done_valid_o   (wr_done_valid),
      .done_tag_o     (wr_done_tag),
      .dead_valid_o   (dead_set[ErrWrite]),
      .dead_tag_o     (dead_tag[ErrWrite]),
      .err_valid_o    (err_req[ErrWrite]),
      .err_ready_i    (err_gnt[ErrWrite]),
      .err_o          (err_src[ErrWrite]),
      .aw_o           (aw),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_o            (w),
      .w_valid_o      (w_valid),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_i            (axi_rsp_i.b),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_ready_o      (b_ready)
  );

  // ALLOCATION STAGE
  // The allocation is registered before any tag decode. Each consumer has its
  // own copy of the register, so no copy drives more than one set of per-tag
  // decoders.
  logic                     alloc_list;
  logic                     alloc_skip;
  logic                     alloc_list_valid_q;
  alloc_t                   alloc_list_q;
  logic                     alloc_list_need_q;
  logic                     alloc_list_skip_q;
  logic                     alloc_din_valid_q;
  alloc_t                   alloc_din_q;
  logic                     alloc_dout_valid_q;
  alloc_t                   alloc_dout_q;
  logic                     alloc_flag_valid_q;
  logic   [TagIdxWidth-1:0] alloc_flag_tag_q;

  // The busy copy of the allocation holds its tag as a high and a low one-hot
  // half, with the valid bit in the high half, so each tag's busy term is one
  // AND gate and no register bit fans out to every tag.
  localparam int unsigned BusyLowWidth = (TagIdxWidth + 1) / 2;
  localparam int unsigned BusyNumLow = 2 ** BusyLowWidth;
  localparam int unsigned BusyNumHigh = (NumTags + BusyNumLow - 1) / BusyNumLow;

  logic                     alloc_busy;
  logic   [BusyNumHigh-1:0] alloc_busy_high_q;
  logic   [ BusyNumLow-1:0] alloc_busy_low_q;

  // A command allocated while the device is lost is answered at once and never
  // sent, so its list is not read.
  assign alloc_skip = alloc_i.error != ErrNone;
  assign alloc_list = (alloc_i.exp_len != '0) && (alloc_i.list_count != '0)
                    && (alloc_i.dir == DirRead || alloc_i.dir == DirWrite) && !fatal_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_list_valid_q <= 1'b0;
      alloc_din_valid_q  <= 1'b0;
      alloc_dout_valid_q <= 1'b0;
      alloc_flag_valid_q <= 1'b0;
      alloc_busy_high_q  <= '0;
    end else begin
      alloc_list_valid_q <= alloc_valid_i;
      alloc_din_valid_q  <= alloc_valid_i;
      alloc_dout_valid_q <= alloc_valid_i;
      alloc_flag_valid_q <= alloc_valid_i;
      for (int unsigned i = 0; i < BusyNumHigh; i++) begin
        alloc_busy_high_q[i] <= alloc_busy
            && (32'(TagIdxWidth'(alloc_i.tag)) / BusyNumLow) == i;
      end
    end
  end

  // Only an allocation whose list must be read holds the tag busy here.
  assign alloc_busy = alloc_valid_i && alloc_list && !alloc_skip;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < BusyNumLow; i++) begin
      alloc_busy_low_q[i] <= (32'(TagIdxWidth'(alloc_i.tag)) % BusyNumLow) == i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      alloc_list_q      <= alloc_i;
      alloc_list_need_q <= alloc_list;
      alloc_list_skip_q <= alloc_skip;
      alloc_din_q       <= alloc_i;
      alloc_dout_q      <= alloc_i;
      alloc_flag_tag_q  <= TagIdxWidth'(alloc_i.tag);
    end
  end

  // LIST PREFETCH
  mo_dma_list #(
      .Cfg(Cfg)
  ) u_list (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_list_valid_q),
      .alloc_room_o     (alloc_ready_o),
      .alloc_i          (alloc_list_q),
      .alloc_list_i     (alloc_list_need_q),
      .alloc_skip_i     (alloc_list_skip_q),
      .cmd_go_valid_o   (cmd_go_valid_o),
      .cmd_go_ready_i   (cmd_go_ready_i),
      .cmd_go_tag_o     (cmd_go_tag_o),
      .rel_valid_i      (rel_valid),
      .rel_ready_o      (rel_ready),
      .rel_tag_i        (rel_tag),
      .rel_group_i      (rel_group),
      .ent_req_i        (ent_req),
      .ent_gnt_o        (ent_gnt),
      .ent_addr_i       (ent_addr),
      .ent_data_o       (ent_data),
      .list_req_valid_o (list_req_valid),
      .list_req_ready_i (list_req_ready),
      .list_req_o       (list_req),
      .list_beat_valid_i(list_beat_valid),
      .list_beat_i      (list_beat),
      .list_done_valid_i(list_done_valid),
      .list_done_i      (list_done),
      .group_valid_o    (group_valid),
      .pending_o        (list_pending)
  );

  // DATA IN
  mo_dma_cursor #(
      .Cfg    (Cfg),
      .RespBuf(1'b1)
  ) u_din_cursor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_din_valid_q),
      .alloc_i      (alloc_din_q),
      .req_valid_i  (din_creq_valid),
      .req_ready_o  (din_creq_ready),
      .req_i        (din_creq),
      .cut_i        (din_cut),
      .cut_left_i   (din_cut_left),
      .group_valid_i(group_valid),
      .ent_req_o    (ent_req[PortDin]),
      .ent_gnt_i    (ent_gnt[PortDin]),
      .ent_addr_o   (ent_addr[PortDin]),
      .ent_data_i   (ent_data),
      .rel_valid_o  (rel_valid[PortDin]),
      .rel_ready_i  (rel_ready[PortDin]),
      .rel_tag_o    (rel_tag[PortDin]),
      .rel_group_o  (rel_group[PortDin]),
      .dead_i       (dead_q),
      .resp_dead_i  (axi_dead_q),
      .dead_valid_o (dead_set[ErrDinCursor]),
      .dead_tag_o   (dead_tag[ErrDinCursor]),
      .err_valid_o  (err_req[ErrDinCursor]),
      .err_ready_i  (err_gnt[ErrDinCursor]),
      .err_o        (err_src[ErrDinCursor]),
      .chunk_valid_o(din_chunk_valid),
      .chunk_ready_i(din_chunk_ready),
      .chunk_o      (din_chunk),
      .made_valid_o (din_made_valid),
      .made_tag_o   (din_made_tag),
      .done_valid_o (din_done_valid),
      .done_tag_o   (din_done_tag),
      .walk_o       (din_walk)
  );

  mo_dma_din #(
      .Cfg(Cfg)
  ) u_din (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .din_hdr_valid_i (din_hdr_valid_i),
      .din_hdr_ready_o (din_hdr_ready_o),
      .din_hdr_i       (din_hdr_i),
      .din_beat_valid_i(din_beat_valid_i),
      .din_beat_ready_o(din_beat_ready_o),
      .din_beat_i      (din_beat_i),
      .creq_valid_o    (din_creq_valid),
      .creq_ready_i    (din_creq_ready),
      .creq_o          (din_creq),
      .creq_done_i     (din_done_valid),
      .cut_o           (din_cut),
      .cut_left_o      (din_cut_left),
      .chunk_valid_i   (din_chunk_valid),
      .chunk_ready_o   (din_chunk_ready),
      .chunk_i         (din_chunk),
      .skip_valid_o    (din_skip_valid),
      .skip_tag_o      (din_skip_tag),
      .burst_valid_o   (burst_valid),
      .burst_ready_i   (burst_ready),
      .burst_o         (burst),
      .beat_valid_o    (wbeat_valid),
      .beat_ready_i    (wbeat_ready),
      .beat_o          (wbeat)
  );

  // DATA OUT
  mo_dma_cursor #(
      .Cfg    (Cfg),
      .RespBuf(1'b0)
  ) u_dout_cursor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_dout_valid_q),
      .alloc_i      (alloc_dout_q),
      .req_valid_i  (dout_creq_valid),
      .req_ready_o  (dout_creq_ready),
      .req_i        (dout_creq),
      .cut_i        (1'b0),
      .cut_left_i   ('0),
      .group_valid_i(group_valid),
      .ent_req_o    (ent_req[PortDout]),
      .ent_gnt_i    (ent_gnt[PortDout]),
      .ent_addr_o   (ent_addr[PortDout]),
      .ent_data_i   (ent_data),
      .rel_valid_o  (rel_valid[PortDout]),
      .rel_ready_i  (rel_ready[PortDout]),
      .rel_tag_o    (rel_tag[PortDout]),
      .rel_group_o  (rel_group[PortDout]),
      .dead_i       (dead_q),
      .resp_dead_i  (axi_dead_q),
      .dead_valid_o (dead_set[ErrDoutCursor]),
      .dead_tag_o   (dead_tag[ErrDoutCursor]),
      .err_valid_o  (err_req[ErrDoutCursor]),
      .err_ready_i  (err_gnt[ErrDoutCursor]),
      .err_o        (err_src[ErrDoutCursor]),
      .chunk_valid_o(dout_chunk_valid),
      .chunk_ready_i(dout_chunk_ready),
      .chunk_o      (dout_chunk),
      .made_valid_o (dout_made_valid),
      .made_tag_o   (dout_made_tag),
      .done_valid_o (dout_done_valid),
      .done_tag_o   (dout_done_tag),
      .walk_o       (dout_walk)
  );

  mo_dma_dout #(
      .Cfg(Cfg)
  ) u_dout (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dout_rd_valid_i  (dout_rd_valid_i),
      .dout_rd_ready_o  (dout_rd_ready_o),
      .dout_rd_i        (dout_rd_i),
      .dout_data_valid_o(dout_data_valid_o),
      .dout_data_o      (dout_data_o),
      .creq_valid_o     (dout_creq_valid),
      .creq_ready_i     (dout_creq_ready),
      .creq_o           (dout_creq),
      .chunk_valid_i    (dout_chunk_valid),
      .chunk_ready_o    (dout_chunk_ready),
      .chunk_i          (dout_chunk),
      .data_req_valid_o (data_req_valid),
      .data_req_ready_i (data_req_ready),
      .data_req_o       (data_req),
      .data_beat_valid_i(data_beat_valid),
      .data_beat_i      (data_beat),
      .dead_i           (dead_q),
      .dead_valid_o     (dead_set[ErrRead]),
      .dead_tag_o       (dead_tag[ErrRead]),
      .err_valid_o      (err_req[ErrRead]),
      .err_ready_i      (err_gnt[ErrRead]),
      .err_o            (err_src[ErrRead])
  );

  // DEAD AND REPORTED FLAGS
  // Any DMA error stops the tag's data. Only AXI errors (0x20, 0x21) also drop
  // its response buffer write, so a scatter list fault (0x25) still writes it.
  logic                          err_any;
  // The one-hot grant picks the source, so the index is not used.
  // verilator lint_off UNUSEDSIGNAL
  logic     [$clog2(NumErr)-1:0] err_idx;
  // verilator lint_on UNUSEDSIGNAL
  dma_err_t                      err_pick;
  logic     [        NumErr-1:0] src_reported;
  logic                          err_out_q;
  logic                          err_any_q;
  dma_err_t                      err_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q     <= '0;
      axi_dead_q <= '0;
      reported_q <= '0;
    end else begin
      for (int s = 0; s < NumErr; s++) begin
        if (dead_set[s]) begin
          dead_q[TagIdxWidth'(dead_tag[s])] <= 1'b1;
        end
        if (dead_set[s] && s != ErrDinCursor && s != ErrDoutCursor) begin
          axi_dead_q[TagIdxWidth'(dead_tag[s])] <= 1'b1;
        end
      end
      if (err_any_q) begin
        reported_q[TagIdxWidth'(err_out.tag)] <= 1'b1;
      end
      if (alloc_flag_valid_q) begin
        dead_q[alloc_flag_tag_q]     <= 1'b0;
        axi_dead_q[alloc_flag_tag_q] <= 1'b0;
        reported_q[alloc_flag_tag_q] <= 1'b0;
      end
    end
  end

  // ERROR REPORTS
  // Every source is taken, and only the first report of a tag goes out.
  mo_rr_arb #(
      .NumReq(NumErr)
  ) u_err_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (err_req),
      .accept_i   (1'b1),
      .valid_o    (err_any),
      .grant_o    (err_gnt),
      .grant_idx_o(err_idx)
  );

  // Each source looks up its own reported flag while the arbiter picks, so the
  // flag read does not wait for the picked tag. The flag is set a cycle after the
  // pick, from the registered report, and the registered tag stands in for it
  // in that cycle.
  always_comb begin
    err_pick = '0;
    for (int s = 0; s < NumErr; s++) begin
      src_reported[s] = reported_q[TagIdxWidth'(err_src[s].tag)]
                      || (err_any_q && (err_out.tag == err_src[s].tag));
      if (err_gnt[s]) begin
        err_pick = dma_err_t'(err_pick | err_src[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_out_q <= 1'b0;
      err_any_q <= 1'b0;
      err_out   <= '0;
    end else begin
      err_out_q <= |(err_gnt & ~src_reported);
      err_any_q <= err_any;
      if (err_any) begin
        err_out <= err_pick;
      end
    end
  end

  assign tag_err_valid_o = err_out_q;
  assign tag_err_o.tag   = err_out.tag;
  assign tag_err_o.code  = err_out.code;
  assign err_valid_o     = err_out_q;
  assign err_o.code      = err_out.code;
  assign err_o.tag_valid = 1'b1;
  assign err_o.tag       = err_out.tag;
  assign err_o.info      = err_out.info;

  // BUSY COUNTS
  // Each Data In packet counts from its header until its cursor pass ends, and
  // each burst from its chunk until its acknowledgement. A chunk passed over
  // after a cut never becomes a burst and counts down when it is passed.
  logic [BusyWidth-1:0] busy_q        [NumTags];
  logic                 hdr_fire;
  logic                 made_q;
  logic                 done_q;
  logic                 wr_done_q;
  logic                 skip_q;
  // Only the low tag bits index the busy counts in small configurations.
  // verilator lint_off UNUSEDSIGNAL
  tag_t                 made_tag_q;
  tag_t                 done_tag_q;
  tag_t                 wr_done_tag_q;
  tag_t                 skip_tag_q;
  // verilator lint_on UNUSEDSIGNAL

  assign hdr_fire = din_hdr_valid_i && din_hdr_ready_o;

  // Cursor and write events reach the counts a cycle late. The header count is
  // taken at once and covers the pass until its own done event, so a count
  // never reads zero early and busy only stays up a cycle longer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      made_q        <= 1'b0;
      made_tag_q    <= '0;
      done_q        <= 1'b0;
      done_tag_q    <= '0;
      wr_done_q     <= 1'b0;
      wr_done_tag_q <= '0;
      skip_q        <= 1'b0;
      skip_tag_q    <= '0;
    end else begin
      made_q        <= din_made_valid;
      made_tag_q    <= din_made_tag;
      done_q        <= din_done_valid;
      done_tag_q    <= din_done_tag;
      wr_done_q     <= wr_done_valid;
      wr_done_tag_q <= wr_done_tag;
      skip_q        <= din_skip_valid;
      skip_tag_q    <= din_skip_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) begin
        busy_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        logic [1:0] inc;
        logic [1:0] dec;
        inc = 2'(hdr_fire && TagIdxWidth'(din_hdr_i.tag) == TagIdxWidth'(t))
            + 2'(made_q && TagIdxWidth'(made_tag_q) == TagIdxWidth'(t));
        dec = 2'(done_q && TagIdxWidth'(done_tag_q) == TagIdxWidth'(t))
            + 2'(wr_done_q && TagIdxWidth'(wr_done_tag_q) == TagIdxWidth'(t))
            + 2'(skip_q && TagIdxWidth'(skip_tag_q) == TagIdxWidth'(t));
        busy_q[t] <= busy_q[t] + BusyWidth'(inc) - BusyWidth'(dec);
      end
    end
  end

  // An open Query write holds its tag busy, because its data reads go on
  // after an early answer as a started Data Out segment's do.
  logic [NumTags-1:0] qry_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qry_busy_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        qry_busy_q[t] <= 1'b0;
        for (int unsigned i = 0; i < QryOpenSlots; i++) begin
          if (qry_open_i[i] && TagIdxWidth'(qry_open_tag_i[i]) == TagIdxWidth'(t)) begin
            qry_busy_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // The registered allocation stands in for the list wait bit in the cycle
  // before the bit is set, so busy rises in the cycle after the handshake.
  // A held grant keeps the tag busy too, because a Data Out segment that has
  // started goes on after the answer, and a list refill for it must find the
  // busy bit already up.
  for (genvar t = 0; t < NumTags; t++) begin : gen_busy
    logic alloc_wait;

    assign alloc_wait = alloc_busy_high_q[t/BusyNumLow] && alloc_busy_low_q[t%BusyNumLow];
    assign busy_o[t]  = (busy_q[t] != '0) || list_pending[t] || din_walk[t] || grant_held_i[t]
                      || qry_busy_q[t] || alloc_wait;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); cfg_ids_a :
  assert property (Cfg.AxiReads <= NumAxiIds && Cfg.AxiWrites <= NumAxiIds);
  alloc_tag_range_a :
  assert property (alloc_valid_i |-> 32'(alloc_i.tag) < NumTags);
  din_tag_range_a :
  assert property (din_hdr_valid_i |-> 32'(din_hdr_i.tag) < NumTags);
  dout_tag_range_a :
  assert property (dout_rd_valid_i |-> 32'(dout_rd_i.tag) < NumTags);
  cmd_go_stable_a :
  assert property (cmd_go_valid_o && !cmd_go_ready_i |=> cmd_go_valid_o && $stable(cmd_go_tag_o));
  desc_rd_stable_a :
  assert property (desc_rd_req_valid_i && !desc_rd_req_ready_o |=> desc_rd_req_valid_i && $stable(
      desc_rd_req_i
  ));
  alloc_stage_a :
  assert property (alloc_valid_i |-> alloc_ready_o);
  alloc_busy_hot_a :
  assert property ($onehot0(alloc_busy_high_q));

  // ANSWERED TAGS
  // Once an answered tag has shown busy low, no list read may start for it. The
  // first list read and the refills of a Data Out segment that has started may
  // still come after the answer, but only while busy has stayed up since.
  logic [NumTags-1:0] drained_q;
  logic               list_fire;

  assign list_fire = list_req_valid && list_req_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '0;
    end else begin
      drained_q <= answered_i & (drained_q | ~busy_o);
    end
  end

  list_after_answer_a :
  assert property (list_fire |-> !(answered_i[TagIdxWidth'(list_req.tag)]
                                   && drained_q[TagIdxWidth'(list_req.tag)]));
  for (genvar t = 0; t < NumTags; t++) begin : gen_busy_a
    busy_no_wrap_a :
    assert property (busy_q[t] != '1);
    busy_after_answer_a :
    assert property ($rose(busy_o[t]) |-> !answered_i[t]);
  end
`endif

endmodule
