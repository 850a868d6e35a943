// Submission fetcher that reads descriptors from the queues into a checked prefetch buffer.
module mo_sqf
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Only enable and max_dout_seg are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  glb_cfg_t                     glb_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         fatal_i,
    input  sq_cfg_t  [Cfg.NumQueues-1:0] sq_cfg_i,
    input  qptr_t    [Cfg.NumQueues-1:0] sq_tail_i,
    output qptr_t    [Cfg.NumQueues-1:0] sq_head_o,
    output logic     [Cfg.NumQueues-1:0] sq_halted_o,

    // Descriptor reads
    output logic         desc_rd_req_valid_o,
    input  logic         desc_rd_req_ready_i,
    output desc_rd_req_t desc_rd_req_o,
    input  logic         desc_rd_rsp_valid_i,
    input  desc_rd_rsp_t desc_rd_rsp_i,

    // Checked descriptors
    output logic sqe_valid_o,
    input  logic sqe_ready_i,
    output sqe_t sqe_o,

    output logic    idle_o,
    output logic    err_valid_o,
    output err_ev_t err_o
);

  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned ReqDepth = 4;  // covers the two address stages and the output
  localparam int unsigned CreditWidth = $clog2(ReqDepth + 1);
  localparam int unsigned IndexShift = $clog2(DescBytes);
  localparam int unsigned OffsetWidth = QueuePtrWidth + IndexShift;  // bits the index reaches
  localparam int unsigned QueueIdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  logic                                room;
  logic                                glb_enable_q;  // configuration, registered here
  logic                                fetch_enable;
  logic         [       NumQueues-1:0] queue_enable;
  logic         [       NumQueues-1:0] pick_enable_q;  // configuration, registered here
  logic                                pick;
  qid_t                                pick_qid;
  logic                                read_valid;
  qptr_t                               read_index;
  addr_t                               read_base;
  logic         [PrefetchIdxWidth-1:0] reserve_slot;
  logic                                buf_full;
  logic                                buf_empty;

  logic         [PrefetchIdxWidth-1:0] read_slot_q;
  logic                                addr_valid_q;
  logic         [                31:0] addr_low_q;
  logic                                addr_carry_q;
  logic         [                31:0] addr_high_q;
  logic         [                15:0] addr_high_low_q;  // lower half of the high word plus one
  logic                                addr_high_wrap_q;  // that half wrapped to zero
  logic         [                16:0] high_low_plus1;
  logic         [                31:0] high_plus1;
  logic         [PrefetchIdxWidth-1:0] addr_slot_q;
  logic         [       OffsetWidth:0] offset_sum;
  logic         [    32-OffsetWidth:0] middle_plus1;
  logic         [    31-OffsetWidth:0] middle;
  desc_rd_req_t                        req_push;
  logic                                req_push_ready;
  logic         [     CreditWidth-1:0] credit_q;
  logic                                req_pop;
  logic         [     CreditWidth-1:0] req_count;

  logic                                rsp_err_valid;
  qid_t                                rsp_err_qid;
  logic                                rsp_err_stale;
  logic                                pop;
  logic                                pop_failed;
  qid_t                                pop_qid;
  logic                                pop_stale;

  qptr_t        [       NumQueues-1:0] head_q;
  logic         [       NumQueues-1:0] halted_q;
  logic                                err_valid_q;
  err_ev_t                             err_q;

  // QUEUE CHOICE
  // The choice sees the enables a cycle late, to keep them off the arbiter inputs. A
  // queue may then be picked in the cycle it is disabled, and that read is handled
  // as any read made before the disable, because the buffer and the heads follow the
  // enable at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_enable_q  <= 1'b0;
      pick_enable_q <= '0;
    end else begin
      glb_enable_q <= glb_cfg_i.enable;
      for (int unsigned n = 0; n < NumQueues; n++) begin
        pick_enable_q[n] <= sq_cfg_i[n].enable;
      end
    end
  end

  // The device-lost flag stops picks in its first cycle, so no read starts once it is set.
  assign fetch_enable = glb_enable_q && !fatal_i;

  mo_sqf_wrr #(
      .NumQueues(NumQueues)
  ) u_wrr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (fetch_enable),
      .queue_enable_i(pick_enable_q),
      .sq_cfg_i      (sq_cfg_i),
      .sq_tail_i     (sq_tail_i),
      .halted_i      (halted_q),
      .room_i        (room),
      .pick_o        (pick),
      .pick_qid_o    (pick_qid),
      .read_valid_o  (read_valid),
      .read_index_o  (read_index),
      .read_base_o   (read_base)
  );

  assign room = !buf_full && (credit_q != '0);

  // ADDRESS
  // The 64-bit add is split at bit 32, with the carry registered between the halves.
  // In the lower half only the bits that the index reaches are added, and their
  // carry selects the bits above them or those bits plus one. The high word plus
  // one is built in two 16-bit steps across the same two stages, so that the
  // carry only selects.
  always_ff @(posedge clk_i) begin
    if (pick) begin
      read_slot_q <= reserve_slot;
    end
  end

  assign offset_sum   = {1'b0, read_base[OffsetWidth-1:0]} + (OffsetWidth + 1)'({read_index, IndexShift'(0)});
  assign middle_plus1 = {1'b0, read_base[31:OffsetWidth]} + 1'b1;
  assign middle       = offset_sum[OffsetWidth] ? middle_plus1[31-OffsetWidth:0] : read_base[31:OffsetWidth];
  assign high_low_plus1 = {1'b0, read_base[47:32]} + 17'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
    end else begin
      addr_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid) begin
      addr_low_q <= {middle, offset_sum[OffsetWidth-1:0]};
      addr_carry_q <= offset_sum[OffsetWidth] && middle_plus1[32-OffsetWidth];
      addr_high_q <= read_base[AddrWidth-1:32];
      addr_high_low_q <= high_low_plus1[15:0];
      addr_high_wrap_q <= high_low_plus1[16];
      addr_slot_q <= read_slot_q;
    end
  end

  assign high_plus1 = {addr_high_q[31:16] + 16'(addr_high_wrap_q), addr_high_low_q};
  assign req_push.addr = {addr_carry_q ? high_plus1 : addr_high_q, addr_low_q};
  assign req_push.slot = addr_slot_q;

  // REQUEST QUEUE
  // A pick takes a credit, so the queue always has room for every read in the
  // address stages.
  mo_fifo #(
      .data_t(desc_rd_req_t),
      .Depth (ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (addr_valid_q),
      .in_ready_o (req_push_ready),
      .in_data_i  (req_push),
      .out_valid_o(desc_rd_req_valid_o),
      .out_ready_i(desc_rd_req_ready_i),
      .out_data_o (desc_rd_req_o),
      .count_o    (req_count)
  );

  assign req_pop = desc_rd_req_valid_o && desc_rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(ReqDepth);
    end else if (pick && !req_pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (req_pop && !pick) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // PREFETCH BUFFER
  mo_sqf_buf #(
      .NumQueues(NumQueues),
      .Depth    (Cfg.PrefetchDepth)
  ) u_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .max_dout_seg_i (glb_cfg_i.max_dout_seg),
      .queue_enable_i (queue_enable),
      .reserve_i      (pick),
      .reserve_qid_i  (pick_qid),
      .reserve_slot_o (reserve_slot),
      .full_o         (buf_full),
      .empty_o        (buf_empty),
      .rsp_valid_i    (desc_rd_rsp_valid_i),
      .rsp_i          (desc_rd_rsp_i),
      .rsp_err_valid_o(rsp_err_valid),
      .rsp_err_qid_o  (rsp_err_qid),
      .rsp_err_stale_o(rsp_err_stale),
      .pop_o          (pop),
      .pop_failed_o   (pop_failed),
      .pop_qid_o      (pop_qid),
      .pop_stale_o    (pop_stale),
      .sqe_valid_o    (sqe_valid_o),
      .sqe_ready_i    (sqe_ready_i),
      .sqe_o          (sqe_o)
  );

  assign idle_o = buf_empty && !sqe_valid_o;

  // STORED HEADS AND HALTS
  // Descriptors read before the queue was last disabled leave without moving
  // its head or halting it.
  always_comb begin
    for (int unsigned n = 0; n < NumQueues; n++) begin
      queue_enable[n] = sq_cfg_i[n].enable;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      halted_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NumQueues; n++) begin
        if (!queue_enable[n]) begin
          head_q[n]   <= '0;
          halted_q[n] <= 1'b0;
        end else begin
          if (pop && !pop_stale && pop_qid == qid_t'(n)) begin
            head_q[n] <= ({1'b0, head_q[n]} + 1'b1 == sq_cfg_i[n].size) ? '0 : head_q[n] + 1'b1;
          end
          if (rsp_err_valid && !rsp_err_stale && rsp_err_qid == qid_t'(n)) begin
            halted_q[n] <= 1'b1;
          end
        end
      end
    end
  end

  assign sq_head_o   = head_q;
  assign sq_halted_o = halted_q;

  // ERROR LOG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= pop && pop_failed;
      if (pop && pop_failed) begin
        err_q.code      <= ErrAxiDesc;
        err_q.tag_valid <= 1'b0;
        err_q.tag       <= tag_t'(pop_qid);
        err_q.info      <= 16'(pop_qid);
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Invariants
  req_room_a :
  assert property (addr_valid_q |-> req_push_ready);
  addr_sum_a :
  assert property (read_valid |=> req_push.addr == $past(
      read_base + AddrWidth'({read_index, IndexShift'(0)})
  ));
  credit_range_a :
  assert property (credit_q <= CreditWidth'(ReqDepth));
  credit_balance_a :
  assert property (32'(credit_q) + 32'(req_count) + 32'(addr_valid_q) + 32'(read_valid) == ReqDepth);
  req_aligned_a :
  assert property (desc_rd_req_valid_o |-> desc_rd_req_o.addr[IndexShift-1:0] == '0);
  req_stable_a :
  assert property (desc_rd_req_valid_o && !desc_rd_req_ready_i |=> desc_rd_req_valid_o && $stable(
      desc_rd_req_o
  ));
  sqe_stable_a :
  assert property (sqe_valid_o && !sqe_ready_i |=> sqe_valid_o && $stable(sqe_o));
  no_pick_when_disabled_a :
  assert property (!glb_enable_q |-> !pick);
  no_pick_when_fatal_a :
  assert property (fatal_i |-> !pick);
  no_pick_when_halted_a :
  assert property (pick |-> !halted_q[pick_qid[QueueIdxWidth-1:0]]);
  idle_means_no_read_a :
  assert property (idle_o |-> !desc_rd_req_valid_o && !addr_valid_q && !read_valid);
`endif

endmodule
