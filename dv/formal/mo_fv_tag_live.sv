// Proof harness for the tag allocator handing out only tags that are not live.
module mo_fv_tag_live
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic     clk_i,
    input logic     rst_ni,
    input glb_cfg_t glb_cfg_i,

    // Fetcher side
    input logic sqe_valid_i,
    input sqe_t sqe_i,

    // Readies of recovery and the receive and DMA tables
    input logic alloc_ready_i,

    // Context reads
    input logic ctx_rd_valid_i,
    input tag_t ctx_rd_tag_i,

    // Completion writer side
    input logic free_valid_i,
    input tag_t free_tag_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // verilator lint_off UNUSEDSIGNAL
  logic   sqe_ready;
  logic   ctx_rd_ready;
  logic   ctx_rsp_valid;
  ctx_t   ctx_rsp;
  logic   tag_idle;
  // verilator lint_on UNUSEDSIGNAL
  logic   alloc_valid;
  logic   alloc_fire;
  alloc_t alloc;

  assign alloc_fire = alloc_valid && alloc_ready_i;

  // UNIT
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
      .alloc_ready_i  (alloc_ready_i),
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

  // LIVE TAGS
  // A tag is live from its allocation until its free, which is the rule the live
  // flags of recovery follow, as mo_fv_tm_retire proves. The completion writer frees
  // only a live tag, once.
  logic [NumTags-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (free_valid_i) begin
        live_q[tag_idx_t'(free_tag_i)] <= 1'b0;
      end
      if (alloc_fire) begin
        live_q[tag_idx_t'(alloc.tag)] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && free_valid_i) begin
      assume (32'(free_tag_i) < NumTags && live_q[tag_idx_t'(free_tag_i)]);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && alloc_fire) begin
      alloc_not_live : assert (32'(alloc.tag) < NumTags && !live_q[tag_idx_t'(alloc.tag)]);
    end
  end

  // INVARIANTS
  // Every tag is in exactly one place: not yet handed out, in the free list, in the
  // allocation slice or live.
  localparam int unsigned NumPlaces = 4 + NumTags;

  tag_t              free_tag   [NumTags];
  logic        [2:0] free_count;
  int unsigned       occurrences[NumTags];

  assign free_count = u_tag.u_free_fifo.count_q;

  always_comb begin
    int unsigned slot;
    for (int unsigned k = 0; k < NumTags; k++) begin
      slot = (32'(u_tag.u_free_fifo.gen_ring_output.rd_ptr_q) + k) % NumTags;
      free_tag[k] = u_tag.u_free_fifo.gen_ring_output.ring_q[slot[1:0]];
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_place
    logic [NumPlaces-1:0] here;

    assign here[0] = 32'(u_tag.fresh_q) <= t;
    assign here[1] = u_tag.u_alloc_slice.main_valid_q
                  && u_tag.u_alloc_slice.main_data_q.tag == tag_t'(t);
    assign here[2] = u_tag.u_alloc_slice.skid_valid_q
                  && u_tag.u_alloc_slice.skid_data_q.tag == tag_t'(t);
    assign here[3] = live_q[t];
    for (genvar k = 0; k < NumTags; k++) begin : gen_free
      assign here[4+k] = k < 32'(free_count) && free_tag[k] == tag_t'(t);
    end

    assign occurrences[t] = $countones(here);

    always_comb begin
      if (rst_ni) begin
        tag_placed : assert (occurrences[t] == 1);
      end
    end
  end

  for (genvar k = 0; k < NumTags; k++) begin : gen_free_check
    always_comb begin
      if (rst_ni && k < 32'(free_count)) begin
        free_range : assert (32'(free_tag[k]) < NumTags);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      fresh_range : assert (32'(u_tag.fresh_q) <= NumTags);
      free_fifo :
      assert (32'(free_count) <= NumTags
              && u_tag.u_free_fifo.gen_ring_output.count_up_q == free_count + 3'd1
              && u_tag.u_free_fifo.gen_ring_output.count_down_q == free_count - 3'd1
              && u_tag.u_free_fifo.out_valid_q == (free_count != '0)
              && 32'(u_tag.u_free_fifo.gen_ring_output.wr_ptr_q)
                 == (32'(u_tag.u_free_fifo.gen_ring_output.rd_ptr_q) + 32'(free_count)) % NumTags);
      slice_order : assert (!u_tag.u_alloc_slice.skid_valid_q || u_tag.u_alloc_slice.main_valid_q);
      if (u_tag.u_alloc_slice.main_valid_q) begin
        slice_main_range : assert (32'(u_tag.u_alloc_slice.main_data_q.tag) < NumTags);
      end
      if (u_tag.u_alloc_slice.skid_valid_q) begin
        slice_skid_range : assert (32'(u_tag.u_alloc_slice.skid_data_q.tag) < NumTags);
      end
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
      cover_all_live : cover (live_q == '1);
    end
  end

endmodule
