// Proof harness for the Data Out buffer offering each segment record once.
module mo_fv_seg_offer
  import mo_pkg::*;
  import mo_rtt_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched segment, held for the whole trace
    input logic     [$clog2(Cfg.NumTags)-1:0] watch_i,
    input len_t                               watch_offset_i,
    input seg_len_t                           watch_length_i,

    input logic                        seg_valid_i,
    input seg_rec_t                    seg_i,
    input logic                        req_valid_i,
    input req_rec_t                    req_i,
    input logic          [NumTags-1:0] ended_next_i,
    input logic          [NumTags-1:0] failed_next_i,
    input logic                        dout_data_valid_i,
    input dout_rd_data_t               dout_data_i,
    input logic                        dout_seg_ready_i,
    input logic                        dout_beat_ready_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned SegDepth = 16;
  localparam int unsigned RingDepth = SegDepth - 1;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  logic             seg_ready;
  logic             dout_seg_valid;
  dout_seg_t        dout_seg;
  // verilator lint_off UNUSEDSIGNAL
  logic             req_ready;
  logic       [9:0] release_slots;
  logic             dout_beat_valid;
  dout_beat_t       dout_beat;
  logic             grant_done_valid;
  tag_t             grant_done_tag;
  logic             fail_valid;
  tag_t             fail_tag;
  logic             tag_err_valid;
  tag_err_t         tag_err;
  logic             err_valid;
  err_ev_t          err;
  // verilator lint_on UNUSEDSIGNAL

  mo_rtt_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .seg_valid_i       (seg_valid_i),
      .seg_ready_o       (seg_ready),
      .seg_i             (seg_i),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready),
      .req_i             (req_i),
      .ended_next_i      (ended_next_i),
      .failed_next_i     (failed_next_i),
      .release_o         (release_slots),
      .dout_data_valid_i (dout_data_valid_i),
      .dout_data_i       (dout_data_i),
      .dout_seg_valid_o  (dout_seg_valid),
      .dout_seg_ready_i  (dout_seg_ready_i),
      .dout_seg_o        (dout_seg),
      .dout_beat_valid_o (dout_beat_valid),
      .dout_beat_ready_i (dout_beat_ready_i),
      .dout_beat_o       (dout_beat),
      .grant_done_valid_o(grant_done_valid),
      .grant_done_tag_o  (grant_done_tag),
      .fail_valid_o      (fail_valid),
      .fail_tag_o        (fail_tag),
      .tag_err_valid_o   (tag_err_valid),
      .tag_err_o         (tag_err),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  // RESET AND WATCHED SEGMENT
  logic     started_q = 1'b0;
  tag_idx_t watch_q;
  len_t     watch_offset_q;
  seg_len_t watch_length_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_q        <= watch_i;
    watch_offset_q <= watch_offset_i;
    watch_length_q <= watch_length_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q && watch_offset_i == watch_offset_q
              && watch_length_i == watch_length_q && watch_length_i != '0);
    end
  end

  // Segments are compared whole, and any byte of one stands for it.
  function automatic logic seg_covers(seg_rec_t record);
    return !record.empty && record.tag == tag_t'(watch_q) && record.offset == watch_offset_q
        && record.length == watch_length_q;
  endfunction

  // A discard record closes a Query write without data, so it offers no bytes.
  function automatic logic out_covers(dout_seg_t seg);
    return !seg.discard && seg.tag == tag_t'(watch_q) && seg.offset == watch_offset_q
        && seg.length == len_t'(watch_length_q);
  endfunction

  // ENVIRONMENT
  // A segment of at least one byte is cut once at most, as mo_fv_seg_fetch proves
  // for every byte it holds.
  logic seg_push;
  logic pushed_q;

  assign seg_push = seg_valid_i && seg_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
    end else if (seg_push && seg_covers(seg_i)) begin
      pushed_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && seg_push && seg_covers(seg_i)) begin
      assume (!pushed_q);
    end
  end

  // OFFERS
  logic watch_offer;
  logic offered_q;

  assign watch_offer = dout_seg_valid && dout_seg_ready_i && out_covers(dout_seg);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else if (watch_offer) begin
      offered_q <= 1'b1;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && watch_offer) begin
      segment_offered_once : assert (pushed_q && !offered_q);
    end
  end

  // INDUCTION INVARIANTS
  // The reader states are RdIdle (0), RdStream (1) and RdDrop (2).
  // Every copy of the watched record still to be offered is counted, in the ring,
  // at the queue head before its offer, or in the offer register.
  logic     [4:0] ring_copies;
  logic     [1:0] head_copy;
  logic     [1:0] offer_copy;
  logic     [3:0] rd_ptr;
  logic     [3:0] wr_ptr;
  logic     [4:0] ring_count;
  seg_rec_t       head;
  logic           head_valid;

  assign rd_ptr     = u_buf.u_segs.gen_output_stage.gen_ring.rd_ptr_q;
  assign wr_ptr     = u_buf.u_segs.gen_output_stage.gen_ring.wr_ptr_q;
  assign ring_count = u_buf.u_segs.gen_output_stage.gen_ring.ring_count_q;
  assign head       = u_buf.u_segs.gen_output_stage.out_data_q;
  assign head_valid = u_buf.u_segs.out_valid_q;
  assign head_copy  = 2'(head_valid && seg_covers(head) && u_buf.rd_state_q != 2'd1);
  assign offer_copy = 2'(u_buf.dout_seg_valid_q && out_covers(u_buf.dout_seg_q));

  logic [4:0] wr_expected;

  assign wr_expected = (5'(rd_ptr) + ring_count >= 5'(RingDepth))
                     ? 5'(rd_ptr) + ring_count - 5'(RingDepth) : 5'(rd_ptr) + ring_count;

  always_comb begin
    ring_copies = '0;
    for (int unsigned i = 0; i < RingDepth; i++) begin
      logic [4:0] distance;
      distance = (5'(i) >= 5'(rd_ptr)) ? 5'(i) - 5'(rd_ptr) : 5'(i) + 5'(RingDepth) - 5'(rd_ptr);
      if (distance < ring_count && seg_covers(u_buf.u_segs.gen_output_stage.gen_ring.ring_q[i])) begin
        ring_copies = ring_copies + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ring_shape :
      assert (32'(rd_ptr) < RingDepth && 32'(wr_ptr) < RingDepth
                           && 32'(ring_count) <= RingDepth
                           && 5'(wr_ptr) == wr_expected
                           && u_buf.u_segs.count_q == ring_count + 5'(head_valid)
                           && (ring_count == '0 || head_valid));
      copies_counted :
      assert (5'(ring_copies) + 5'(head_copy) + 5'(offer_copy) + 5'(offered_q) <= 5'(pushed_q));
      if (u_buf.rd_state_q != 2'd0) begin
        busy_has_head : assert (head_valid && !head.empty);
      end
      state_known : assert (u_buf.rd_state_q != 2'd3);
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_offer : cover (watch_offer);
      cover_offer_behind : cover (watch_offer && ring_count != '0);
      cover_offer_query : cover (watch_offer && dout_seg.query);
      cover_discard : cover (dout_seg_valid && dout_seg_ready_i && dout_seg.discard);
    end
  end

endmodule
