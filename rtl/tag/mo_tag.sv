// Tag allocator with the free tag list and the per-tag context SRAM.
module mo_tag
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg
) (
    input logic     clk_i,
    input logic     rst_ni,
    // Only tag_limit is read here.
    // verilator lint_off UNUSEDSIGNAL
    input glb_cfg_t glb_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Checked descriptors
    input  logic sqe_valid_i,
    output logic sqe_ready_o,
    input  sqe_t sqe_i,

    // Allocation broadcast
    output logic   alloc_valid_o,
    input  logic   alloc_ready_i,
    output alloc_t alloc_o,

    // Context reads
    input  logic ctx_rd_valid_i,
    output logic ctx_rd_ready_o,
    input  tag_t ctx_rd_tag_i,
    output logic ctx_rsp_valid_o,
    output ctx_t ctx_rsp_o,

    // Tag return
    input logic free_valid_i,
    input tag_t free_tag_i,

    output logic idle_o
);

  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned CountWidth = TagWidth + 1;
  localparam int unsigned RamAddrWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam logic [CountWidth-1:0] AllTags = CountWidth'(NumTags);

  logic   [       CountWidth-1:0] fresh_q;  // tags never handed out since reset
  logic                           fresh_left;
  logic                           recycled_valid;
  tag_t                           recycled_tag;
  logic                           recycled_pop;
  logic                           free_push_ready;
  logic   [$clog2(NumTags+1)-1:0] free_count;
  tag_t                           next_tag;
  logic                           tag_avail;

  logic   [       CountWidth-1:0] live_q;
  logic                           live_up;
  logic                           live_down;
  logic   [       CountWidth-1:0] tag_limit_q;  // configuration, registered here
  logic                           under_limit_q;
  logic                           out_ready;
  logic                           can_alloc;
  logic                           read_first_q;
  logic                           alloc_fire;
  logic                           read_fire;
  alloc_t                         record;
  ctx_t                           ctx_wdata;
  ctx_t                           ctx_rdata;
  logic                           ram_req;
  logic   [     RamAddrWidth-1:0] ram_addr;
  logic                           read_pending_q;
  logic                           ctx_rsp_valid_q;
  ctx_t                           ctx_rsp_q;

  // FREE TAGS
  // After reset the tags come from a counter in order 0 to NumTags-1, which is
  // exactly what a FIFO filled at reset would give. Returned tags queue behind
  // it, so no init sequence and no reset values on the list are needed.
  assign fresh_left = (fresh_q != AllTags);

  // The list is read in place, so the allocation handshake that follows a context
  // read request steers only its pointers and counts.
  mo_fifo #(
      .data_t    (tag_t),
      .Depth     (NumTags),
      .RingOutput(1'b1)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (free_valid_i),
      .in_ready_o (free_push_ready),
      .in_data_i  (free_tag_i),
      .out_valid_o(recycled_valid),
      .out_ready_i(recycled_pop),
      .out_data_o (recycled_tag),
      .count_o    (free_count)
  );

  assign next_tag     = fresh_left ? fresh_q[TagWidth-1:0] : recycled_tag;
  assign tag_avail    = fresh_left || recycled_valid;
  assign recycled_pop = alloc_fire && !fresh_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (alloc_fire && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // LIVE COUNT
  // A tag counts as live from the cycle it leaves the list, while its record
  // still waits in the output slice.
  assign live_up   = alloc_fire && !free_valid_i;
  assign live_down = free_valid_i && !alloc_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (live_up) begin
      live_q <= live_q + 1'b1;
    end else if (live_down) begin
      live_q <= live_q - 1'b1;
    end
  end

  // The limit check is registered, with the new live count taken from the three
  // compares of its possible values. A new limit applies two cycles after it is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_limit_q   <= '0;
      under_limit_q <= 1'b0;
    end else begin
      tag_limit_q <= glb_cfg_i.tag_limit;
      if (live_up) begin
        under_limit_q <= (live_q + 1'b1 < tag_limit_q);
      end else if (live_down) begin
        under_limit_q <= (live_q <= tag_limit_q);
      end else begin
        under_limit_q <= (live_q < tag_limit_q);
      end
    end
  end

  assign idle_o         = (live_q == '0);

  // PORT SHARING
  // Allocation writes and context reads share the one RAM port. When both
  // want it, the one that lost last time goes first, so each side gets at
  // least every other cycle.
  assign can_alloc      = tag_avail && under_limit_q && out_ready;
  assign sqe_ready_o    = can_alloc && !(ctx_rd_valid_i && read_first_q);
  assign ctx_rd_ready_o = !(sqe_valid_i && can_alloc && !read_first_q);
  assign alloc_fire     = sqe_valid_i && sqe_ready_o;
  assign read_fire      = ctx_rd_valid_i && ctx_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_first_q <= 1'b0;
    end else if (alloc_fire) begin
      read_first_q <= 1'b1;
    end else if (read_fire) begin
      read_first_q <= 1'b0;
    end
  end

  // CONTEXT SRAM
  always_comb begin
    ctx_wdata.kind       = sqe_i.desc.kind;
    ctx_wdata.dir        = sqe_i.desc.dir;
    ctx_wdata.lun        = sqe_i.desc.lun;
    ctx_wdata.exp_len    = sqe_i.desc.exp_len;
    ctx_wdata.query_func = sqe_i.desc.query_func;
    ctx_wdata.opaque     = sqe_i.desc.opaque;
  end

  assign ram_req  = alloc_fire || read_fire;
  assign ram_addr = alloc_fire ? RamAddrWidth'(next_tag) : RamAddrWidth'(ctx_rd_tag_i);

  mo_ram_sp #(
      .Width($bits(ctx_t)),
      .Depth(NumTags)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (alloc_fire),
      .addr_i (ram_addr),
      .wdata_i(ctx_wdata),
      .rdata_o(ctx_rdata)
  );

  // The RAM output is registered once more before it leaves the unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q  <= 1'b0;
      ctx_rsp_valid_q <= 1'b0;
    end else begin
      read_pending_q  <= read_fire;
      ctx_rsp_valid_q <= read_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      ctx_rsp_q <= ctx_rdata;
    end
  end

  assign ctx_rsp_valid_o = ctx_rsp_valid_q;
  assign ctx_rsp_o       = ctx_rsp_q;

  // ALLOCATION RECORD
  always_comb begin
    record.tag        = next_tag;
    record.sq_id      = sqe_i.sq_id;
    record.kind       = sqe_i.desc.kind;
    record.dir        = sqe_i.desc.dir;
    record.lun        = sqe_i.desc.lun;
    record.cmd_id     = sqe_i.desc.cmd_id;
    record.exp_len    = sqe_i.desc.exp_len;
    record.list_addr  = sqe_i.desc.list_addr;
    record.list_count = sqe_i.desc.list_count;
    record.resp_addr  = sqe_i.desc.resp_addr;
    record.resp_len   = sqe_i.desc.resp_len;
    record.error      = sqe_i.error;
  end

  mo_skid #(
      .data_t(alloc_t)
  ) u_alloc_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc_fire),
      .in_ready_o (out_ready),
      .in_data_i  (record),
      .out_valid_o(alloc_valid_o),
      .out_ready_i(alloc_ready_i),
      .out_data_o (alloc_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [NumTags-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (free_valid_i) begin
        held_q[RamAddrWidth'(free_tag_i)] <= 1'b0;
      end
      if (alloc_fire) begin
        held_q[RamAddrWidth'(next_tag)] <= 1'b1;
      end
    end
  end

  initial begin
    assert (NumTags >= 2 && NumTags <= 2 ** TagWidth)
    else $fatal(1, "tag count out of range");
  end

  alloc_not_held_a :
  assert property (alloc_fire |-> !held_q[RamAddrWidth'(next_tag)] && 32'(next_tag) < NumTags);
  free_held_a :
  assert property (free_valid_i |-> held_q[RamAddrWidth'(free_tag_i)] && 32'(free_tag_i) < NumTags);
  free_never_refused_a :
  assert property (free_valid_i |-> free_push_ready);
  live_matches_held_a :
  assert property (32'(live_q) == $countones(held_q));
  tags_conserved_a :
  assert property (32'(fresh_q) == 32'(free_count) + 32'(live_q));
  live_within_limit_a :
  assert property (alloc_fire |-> live_q < $past(tag_limit_q));
  under_limit_a :
  assert property ($past(rst_ni) |-> under_limit_q == (live_q < $past(tag_limit_q)));
  port_exclusive_a :
  assert property (!(alloc_fire && read_fire));
  read_tag_held_a :
  assert property (read_fire |-> held_q[RamAddrWidth'(ctx_rd_tag_i)] && 32'(ctx_rd_tag_i) < NumTags);
  sqe_hold_a :
  assert property (sqe_valid_i && !sqe_ready_o |=> sqe_valid_i && $stable(sqe_i));
  ctx_read_not_starved_a :
  assert property (ctx_rd_valid_i && !ctx_rd_ready_o |=> ctx_rd_ready_o || !ctx_rd_valid_i);
`endif

endmodule
