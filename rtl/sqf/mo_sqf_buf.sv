// Prefetch slots that collect descriptor beats, check them and hand them out in order.
module mo_sqf_buf
  import mo_pkg::*;
#(
    parameter int unsigned NumQueues = 32,
    parameter int unsigned Depth = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [DoutSegWidth-1:0] max_dout_seg_i,
    input logic [   NumQueues-1:0] queue_enable_i,

    // Slot reservation
    input  logic                        reserve_i,
    input  qid_t                        reserve_qid_i,
    output logic [PrefetchIdxWidth-1:0] reserve_slot_o,
    output logic                        full_o,
    output logic                        empty_o,

    // Returned beats
    input  logic         rsp_valid_i,
    input  desc_rd_rsp_t rsp_i,
    output logic         rsp_err_valid_o,
    output qid_t         rsp_err_qid_o,
    output logic         rsp_err_stale_o,

    // Descriptors leaving, handed out or discarded
    output logic pop_o,
    output logic pop_failed_o,
    output qid_t pop_qid_o,
    output logic pop_stale_o,

    output logic sqe_valid_o,
    input  logic sqe_ready_i,
    output sqe_t sqe_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned QueueIdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam logic [PrefetchIdxWidth-1:0] LastSlot = PrefetchIdxWidth'(Depth - 1);

  // Only bytes 0 to 47 of a descriptor are kept, because the rest is reserved.
  typedef struct packed {
    desc_kind_e  kind;
    dir_e        dir;
    lun_t        lun;
    cmd_id_t     cmd_id;
    len_t        exp_len;
    logic [15:0] list_count;
    logic [15:0] resp_len;
    logic [7:0]  query_func;
    err_code_e   check;
  } head_fields_t;

  typedef struct packed {
    addr_t resp_addr;
    addr_t list_addr;
  } addr_fields_t;

  logic [PrefetchIdxWidth-1:0] wr_ptr_q;
  logic [PrefetchIdxWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;

  logic [DescBeats-1:0] seen_q[Depth];
  logic [Depth-1:0] failed_q;
  logic [Depth-1:0] stale_q;  // queue disabled since the slot was reserved
  qid_t qid_q[Depth];
  head_fields_t head_q[Depth];
  logic [AxiDataWidth-1:0] opaque_q[Depth];
  addr_fields_t addr_q[Depth];

  logic rsp_valid_q;
  desc_rd_rsp_t rsp_q;
  // Beat 0 holds every field that is checked or kept from bytes 0 to 15.
  // verilator lint_off UNUSEDSIGNAL
  desc_t rsp_desc;
  // verilator lint_on UNUSEDSIGNAL
  head_fields_t rsp_head;

  logic head_done;
  logic head_failed;
  logic out_load;
  logic sqe_valid_q;
  sqe_t sqe_q;

  // DESCRIPTOR CHECKS
  // First failing check wins.
  function automatic err_code_e check_desc(desc_kind_e kind, dir_e dir, len_t exp_len,
                                           logic [15:0] list_count,
                                           logic [DoutSegWidth-1:0] max_seg);
    logic no_data;
    logic dir_none;
    no_data  = (exp_len == '0);
    dir_none = (dir == DirNone);
    if (kind == DescBad) begin
      return ErrDescKind;
    end else if (exp_len > MaxTransferBytes) begin
      return ErrDescLength;
    end else if ((dir == DirBad) || (no_data != dir_none) || (kind == DescNop && !dir_none) ||
                 (kind == DescQuery && dir == DirRead)) begin
      return ErrDescDir;
    end else if (!no_data && list_count == '0) begin
      return ErrDescList;
    end else if (kind == DescQuery && dir == DirWrite && exp_len > len_t'(max_seg)) begin
      return ErrDescQuery;
    end
    return ErrNone;
  endfunction

  // BEAT CAPTURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_q <= rsp_i;
    end
  end

  assign rsp_desc = desc_t'({(DescBytes * 8 - AxiDataWidth)'(0), rsp_q.data});

  always_comb begin
    rsp_head.kind = rsp_desc.kind;
    rsp_head.dir = rsp_desc.dir;
    rsp_head.lun = rsp_desc.lun;
    rsp_head.cmd_id = rsp_desc.cmd_id;
    rsp_head.exp_len = rsp_desc.exp_len;
    rsp_head.list_count = rsp_desc.list_count;
    rsp_head.resp_len = rsp_desc.resp_len;
    rsp_head.query_func = rsp_desc.query_func;
    rsp_head.check = check_desc(rsp_desc.kind, rsp_desc.dir, rsp_desc.exp_len, rsp_desc.list_count,
                                max_dout_seg_i);
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_q) begin
      case (rsp_q.beat)
        2'd0: head_q[rsp_q.slot] <= rsp_head;
        2'd1: opaque_q[rsp_q.slot] <= rsp_q.data;
        2'd2: addr_q[rsp_q.slot] <= addr_fields_t'(rsp_q.data);
        default: ;
      endcase
    end
  end

  assign rsp_err_valid_o = rsp_valid_q && rsp_q.err;
  assign rsp_err_qid_o   = qid_q[rsp_q.slot];
  assign rsp_err_stale_o = stale_q[rsp_q.slot];

  // SLOT STATE
  assign head_done       = (count_q != '0) && (&seen_q[rd_ptr_q]);
  assign head_failed     = failed_q[rd_ptr_q];
  assign out_load        = !sqe_valid_q || sqe_ready_i;
  assign pop_o           = head_done && (head_failed || out_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Depth; s++) begin
        seen_q[s] <= '0;
      end
      failed_q <= '0;
    end else begin
      if (rsp_valid_q) begin
        seen_q[rsp_q.slot][rsp_q.beat] <= 1'b1;
        if (rsp_q.err) begin
          failed_q[rsp_q.slot] <= 1'b1;
        end
      end
      if (pop_o) begin
        seen_q[rd_ptr_q]   <= '0;
        failed_q[rd_ptr_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_i) begin
      qid_q[wr_ptr_q] <= reserve_qid_i;
    end
  end

  // A queue that is disabled while its descriptors are in the buffer may be
  // enabled again before they leave. Marking them keeps them from moving the
  // stored head or halt of the new queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Depth; s++) begin
        if (reserve_i && wr_ptr_q == PrefetchIdxWidth'(s)) begin
          stale_q[s] <= 1'b0;
        end else if (!queue_enable_i[QueueIdxWidth'(qid_q[s])]) begin
          stale_q[s] <= 1'b1;
        end
      end
    end
  end


  // RING POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (reserve_i) begin
        wr_ptr_q <= (wr_ptr_q == LastSlot) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_o) begin
        rd_ptr_q <= (rd_ptr_q == LastSlot) ? '0 : rd_ptr_q + 1'b1;
      end
      if (reserve_i && !pop_o) begin
        count_q <= count_q + 1'b1;
      end else if (pop_o && !reserve_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign reserve_slot_o = wr_ptr_q;
  assign full_o         = (count_q == CountWidth'(Depth));
  assign empty_o        = (count_q == '0);

  assign pop_failed_o   = head_failed;
  assign pop_qid_o      = qid_q[rd_ptr_q];
  assign pop_stale_o    = stale_q[rd_ptr_q];

  // HAND-OUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sqe_valid_q <= 1'b0;
    end else if (out_load) begin
      sqe_valid_q <= head_done && !head_failed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && head_done && !head_failed) begin
      sqe_q                 <= '0;
      sqe_q.sq_id           <= qid_q[rd_ptr_q];
      sqe_q.error           <= head_q[rd_ptr_q].check;
      sqe_q.desc.kind       <= head_q[rd_ptr_q].kind;
      sqe_q.desc.dir        <= head_q[rd_ptr_q].dir;
      sqe_q.desc.lun        <= head_q[rd_ptr_q].lun;
      sqe_q.desc.cmd_id     <= head_q[rd_ptr_q].cmd_id;
      sqe_q.desc.exp_len    <= head_q[rd_ptr_q].exp_len;
      sqe_q.desc.list_count <= head_q[rd_ptr_q].list_count;
      sqe_q.desc.resp_len   <= head_q[rd_ptr_q].resp_len;
      sqe_q.desc.query_func <= head_q[rd_ptr_q].query_func;
      sqe_q.desc.opaque     <= opaque_q[rd_ptr_q];
      sqe_q.desc.list_addr  <= addr_q[rd_ptr_q].list_addr;
      sqe_q.desc.resp_addr  <= addr_q[rd_ptr_q].resp_addr;
    end
  end

  assign sqe_valid_o = sqe_valid_q;
  assign sqe_o       = sqe_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [Depth-1:0] reserved_q;  // slots between reservation and pop

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      if (reserve_i) begin
        reserved_q[wr_ptr_q] <= 1'b1;
      end
      if (pop_o) begin
        reserved_q[rd_ptr_q] <= 1'b0;
      end
    end
  end

  initial begin
    assert (Depth >= 2 && Depth <= 2 ** PrefetchIdxWidth)
    else $fatal(1, "prefetch depth out of range");
  end

  no_reserve_when_full_a :
  assert property (reserve_i |-> !full_o);
  beat_to_reserved_slot_a :
  assert property (rsp_valid_q |-> reserved_q[rsp_q.slot]);
  reserved_count_a :
  assert property ($countones(reserved_q) == 32'(count_q));
  beat_once_a :
  assert property (rsp_valid_q |-> !seen_q[rsp_q.slot][rsp_q.beat]);
  no_beat_on_pop_a :
  assert property (pop_o && rsp_valid_q |-> rsp_q.slot != rd_ptr_q);
  sqe_stable_a :
  assert property (sqe_valid_o && !sqe_ready_i |=> sqe_valid_o && $stable(sqe_o));
  count_range_a :
  assert property (count_q <= CountWidth'(Depth));
`endif

endmodule
