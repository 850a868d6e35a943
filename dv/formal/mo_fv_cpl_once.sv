// Proof harness for one entry and one free per retire record in the completion writer.
module mo_fv_cpl_once
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned NumQueues = Cfg.NumQueues
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag, held for the whole trace
    input logic [$clog2(Cfg.NumTags)-1:0] watch_i,

    // Retire records from recovery
    input logic    retire_valid_i,
    input retire_t retire_i,
    input logic    answer_valid_i,
    input answer_t answer_i,

    // Task management entries and event interrupts
    input logic    tm_cpl_valid_i,
    input tm_cpl_t tm_cpl_i,
    input logic    event_irq_i,

    // Completion writer inputs
    input glb_cfg_t                 glb_cfg_i,
    input sq_cfg_t  [NumQueues-1:0] sq_cfg_i,
    input cq_cfg_t  [NumQueues-1:0] cq_cfg_i,
    input qptr_t    [NumQueues-1:0] cq_head_i,
    input logic     [NumQueues-1:0] cq_head_wr_i,
    input qptr_t    [NumQueues-1:0] sq_head_i,
    input logic                     cpl_wr_ready_i,
    input logic                     cpl_ack_valid_i,
    input logic                     cpl_ack_err_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned CountWidth = 5;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // verilator lint_off UNUSEDSIGNAL
  qptr_t       [NumQueues-1:0] cq_tail;
  logic        [NumQueues-1:0] irq;
  logic                        cpl_idle;
  logic                        err_valid;
  err_ev_t                     err;
  // verilator lint_on UNUSEDSIGNAL
  logic                        retire_ready;
  logic                        tm_cpl_ready;
  logic                        cpl_wr_valid;
  cpl_wr_req_t                 cpl_wr;
  logic                        free_valid;
  tag_t                        free_tag;

  // UNIT
  mo_cpl #(
      .Cfg(Cfg)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .glb_cfg_i      (glb_cfg_i),
      .sq_cfg_i       (sq_cfg_i),
      .cq_cfg_i       (cq_cfg_i),
      .cq_head_i      (cq_head_i),
      .cq_head_wr_i   (cq_head_wr_i),
      .sq_head_i      (sq_head_i),
      .answer_valid_i (answer_valid_i),
      .answer_i       (answer_i),
      .retire_valid_i (retire_valid_i),
      .retire_ready_o (retire_ready),
      .retire_i       (retire_i),
      .tm_cpl_valid_i (tm_cpl_valid_i),
      .tm_cpl_ready_o (tm_cpl_ready),
      .tm_cpl_i       (tm_cpl_i),
      .event_irq_i    (event_irq_i),
      .cpl_wr_valid_o (cpl_wr_valid),
      .cpl_wr_ready_i (cpl_wr_ready_i),
      .cpl_wr_o       (cpl_wr),
      .cpl_ack_valid_i(cpl_ack_valid_i),
      .cpl_ack_err_i  (cpl_ack_err_i),
      .free_valid_o   (free_valid),
      .free_tag_o     (free_tag),
      .cq_tail_o      (cq_tail),
      .irq_o          (irq),
      .idle_o         (cpl_idle),
      .err_valid_o    (err_valid),
      .err_o          (err)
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
  // Recovery offers a record only for a tag whose last record was freed, as
  // mo_fv_tm_retire proves, and holds it until taken. Only the watched tag has bit 0
  // of its command identifier set, so an entry with that bit belongs to it.
  logic    [   NumTags-1:0] taken_q;
  logic                     retire_wait_q;
  retire_t                  retire_held_q;
  logic                     retire_fire;
  logic    [CountWidth-1:0] writes_q;  // entry writes taken and not yet acknowledged
  logic                     write_fire;
  logic                     free_fire;

  assign retire_fire = retire_valid_i && retire_ready;
  assign write_fire  = cpl_wr_valid && cpl_wr_ready_i;
  assign free_fire   = free_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      retire_wait_q <= 1'b0;
    end else begin
      retire_wait_q <= retire_valid_i && !retire_ready;
      if (free_fire) begin
        taken_q[tag_idx_t'(free_tag)] <= 1'b0;
      end
      if (retire_fire) begin
        taken_q[tag_idx_t'(retire_i.tag)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    retire_held_q <= retire_i;
  end

  // Recovery holds a task management entry until taken.
  logic    tm_wait_q;
  tm_cpl_t tm_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_wait_q <= 1'b0;
    end else begin
      tm_wait_q <= tm_cpl_valid_i && !tm_cpl_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    tm_held_q <= tm_cpl_i;
  end

  always_comb begin
    if (rst_ni && tm_wait_q) begin
      assume (tm_cpl_valid_i && tm_cpl_i == tm_held_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (retire_wait_q) begin
        assume (retire_valid_i && retire_i == retire_held_q);
      end
      if (retire_valid_i) begin
        assume (32'(retire_i.tag) < NumTags && 32'(retire_i.sq_id) < NumQueues);
        assume (!taken_q[tag_idx_t'(retire_i.tag)]);
        assume ((retire_i.tag == tag_t'(watch_q)) == retire_i.cmd_id[0]);
      end
    end
  end

  // The DMA acknowledges entry writes in the order it took them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + CountWidth'(write_fire) - CountWidth'(cpl_ack_valid_i);
    end
  end

  always_comb begin
    if (rst_ni && cpl_ack_valid_i) begin
      assume (writes_q != '0);
    end
  end

  // WATCHED TAG
  logic                        picked_q;
  logic                        written_q;
  logic                        acked_q;
  logic       [CountWidth-1:0] ahead_q;  // acknowledgements due before the watched entry
  logic                        watch_pick;
  cpl_entry_t                  write_entry;
  logic                        watch_write;
  logic                        watch_ack;
  logic                        watch_free;

  assign watch_pick  = retire_fire && retire_i.tag == tag_t'(watch_q);
  assign write_entry = cpl_wr.data;
  assign watch_write = write_fire && write_entry.kind == CplCommand && write_entry.cmd_id[0];
  assign watch_ack   = cpl_ack_valid_i && written_q && !acked_q && ahead_q == '0;
  assign watch_free  = free_fire && free_tag == tag_t'(watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q  <= 1'b0;
      written_q <= 1'b0;
      acked_q   <= 1'b0;
      ahead_q   <= '0;
    end else begin
      if (watch_pick) begin
        picked_q  <= 1'b1;
        written_q <= 1'b0;
        acked_q   <= 1'b0;
      end else if (watch_free) begin
        picked_q <= 1'b0;
      end
      if (watch_write) begin
        written_q <= 1'b1;
        ahead_q   <= writes_q - CountWidth'(cpl_ack_valid_i);
      end else if (cpl_ack_valid_i && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watch_ack) begin
        acked_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // One entry per record, written after the record was taken
      if (watch_write) begin
        write_once : assert (picked_q && !written_q);
      end
      // Free only of a taken tag, after its entry's own acknowledgement
      if (free_fire) begin
        free_taken : assert (32'(free_tag) < NumTags && taken_q[tag_idx_t'(free_tag)]);
      end
      if (watch_free) begin
        free_after_ack : assert (written_q && acked_q);
      end
    end
  end

  // INVARIANTS
  // These place every taken tag in exactly one stage of the writer and follow the
  // watched entry through the write and acknowledgement order, so the induction
  // starts only from states that reset can reach.
  localparam int unsigned FlightDepth = 8;
  localparam int unsigned FlightRing = FlightDepth - 1;
  localparam int unsigned ListLength = NumTags;

  typedef struct packed {
    qid_t      sq_id;
    cmd_id_t   cmd_id;
    ans_src_e  source;
    err_code_e error;
  } info_t;

  // Flight queue in order, oldest first
  tag_t              flight_tag   [FlightDepth];
  logic              flight_tm    [FlightDepth];  // task management entry, no tag
  logic        [3:0] flight_count;
  logic        [1:0] out_count;
  cpl_entry_t        out_entry    [          2];
  info_t             info_rd;
  info_t             info_word    [    NumTags];
  tag_idx_t          list_node    [  NumQueues]                                   [ListLength];
  int unsigned       occurrences  [    NumTags];

  assign flight_count = u_cpl.u_flight.count_q;
  assign out_count    = u_cpl.u_out.count_q;
  assign out_entry[0] = u_cpl.u_out.gen_ring_output.ring_q[u_cpl.u_out.gen_ring_output.rd_ptr_q].data;
  assign out_entry[1] = u_cpl.u_out.gen_ring_output.ring_q[!u_cpl.u_out.gen_ring_output.rd_ptr_q].data;
  assign info_rd      = u_cpl.u_info.gen_flops.rd_data_q;

  for (genvar t = 0; t < NumTags; t++) begin : gen_info
    assign info_word[t] = u_cpl.u_info.gen_flops.mem_q[t];
  end

  always_comb begin
    int unsigned slot;
    flight_tag[0] = u_cpl.u_flight.gen_output_stage.out_data_q.tag;
    flight_tm[0]  = u_cpl.u_flight.gen_output_stage.out_data_q.tm;
    for (int unsigned k = 1; k < FlightDepth; k++) begin
      slot = 32'(u_cpl.u_flight.gen_output_stage.gen_ring.rd_ptr_q) + k - 1;
      if (slot >= FlightRing) begin
        slot = slot - FlightRing;
      end
      flight_tag[k] = u_cpl.u_flight.gen_output_stage.gen_ring.ring_q[slot[2:0]].tag;
      flight_tm[k]  = u_cpl.u_flight.gen_output_stage.gen_ring.ring_q[slot[2:0]].tm;
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : gen_list
    // A head moves in the cycle after its pop, so until then the list starts
    // at the popped tag's successor.
    assign list_node[q][0] = u_cpl.u_list.advance_q[q]
        ? u_cpl.u_list.next_q[u_cpl.u_list.head_q[q]] : u_cpl.u_list.head_q[q];
    for (genvar k = 1; k < ListLength; k++) begin : gen_node
      assign list_node[q][k] = u_cpl.u_list.next_q[list_node[q][k-1]];
    end
  end

  localparam int unsigned NumPlaces = 3 + NumQueues * ListLength + FlightDepth;

  for (genvar t = 0; t < NumTags; t++) begin : gen_place
    logic [NumPlaces-1:0] here;

    assign here[0] = u_cpl.pick_valid_q && u_cpl.pick_q.tag == tag_t'(t);
    assign here[1] = u_cpl.link_valid_q && u_cpl.link_tag_q == tag_idx_t'(t);
    assign here[2] = u_cpl.ack_valid_q && !u_cpl.ack_q.tm && u_cpl.ack_q.tag == tag_t'(t);
    for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
      for (genvar k = 0; k < ListLength; k++) begin : gen_node
        assign here[3+q*ListLength+k] = k < 32'(u_cpl.u_list.count_q[q])
                                      && list_node[q][k] == tag_idx_t'(t);
      end
    end
    for (genvar k = 0; k < FlightDepth; k++) begin : gen_flight
      assign here[3+NumQueues*ListLength+k] = k < 32'(flight_count) && !flight_tm[k]
                                            && flight_tag[k] == tag_t'(t);
    end

    assign occurrences[t] = $countones(here);
  end

  always_comb begin
    if (rst_ni) begin
      // Queue occupancy
      flight_fifo :
      assert (flight_count <= 4'(FlightDepth)
              && flight_count == 4'(u_cpl.u_flight.gen_output_stage.gen_ring.ring_count_q)
                                 + 4'(u_cpl.u_flight.out_valid_q)
              && u_cpl.u_flight.out_valid_q == (flight_count != '0)
              && u_cpl.u_flight.gen_output_stage.gen_ring.rd_ptr_q < 3'(FlightRing)
              && u_cpl.u_flight.gen_output_stage.gen_ring.wr_ptr_q < 3'(FlightRing)
              && 32'(u_cpl.u_flight.gen_output_stage.gen_ring.wr_ptr_q)
                 == (32'(u_cpl.u_flight.gen_output_stage.gen_ring.rd_ptr_q)
                     + 32'(u_cpl.u_flight.gen_output_stage.gen_ring.ring_count_q)) % FlightRing);
      out_fifo :
      assert (out_count <= 2'd2
              && u_cpl.u_out.gen_ring_output.count_up_q == out_count + 2'd1
              && u_cpl.u_out.gen_ring_output.count_down_q == out_count - 2'd1
              && u_cpl.u_out.out_valid_q == (out_count != '0)
              && u_cpl.u_out.gen_ring_output.wr_ptr_q
                 == (u_cpl.u_out.gen_ring_output.rd_ptr_q ^ out_count[0]));
      pop_copies :
      assert (u_cpl.pop_list_q == u_cpl.pop_q && u_cpl.sel_base_hot_q == u_cpl.sel_hot_q);
      stage_room :
      assert (32'(out_count) + 32'(u_cpl.c_valid_q) + 32'(u_cpl.pop_q) <= 2
              && 32'(flight_count) + 32'(u_cpl.pop_q) <= FlightDepth);
      flight_split :
      assert (32'(writes_q) + 32'(out_count) + 32'(u_cpl.c_valid_q) == 32'(flight_count));
      if (u_cpl.pop_q) begin
        pop_select :
        assert (u_cpl.sel_hot_q == (NumQueues'(1) << u_cpl.sel_q)
                && (u_cpl.tm_pick_q || u_cpl.u_list.count_q[u_cpl.sel_q] != '0));
      end

      if (u_cpl.pick_valid_q) begin
        pick_tag_range :
        assert (32'(u_cpl.pick_q.tag) < NumTags && 32'(u_cpl.pick_q.sq_id) < NumQueues
                && u_cpl.pick_q.cmd_id[0] == (u_cpl.pick_q.tag == tag_t'(watch_q)));
      end
      if (u_cpl.ack_valid_q && !u_cpl.ack_q.tm) begin
        ack_tag_range : assert (32'(u_cpl.ack_q.tag) < NumTags);
      end
      if (u_cpl.link_valid_q) begin
        link_info : assert (info_word[u_cpl.link_tag_q].cmd_id[0] == (u_cpl.link_tag_q == watch_q));
      end

      // Entries waiting to be written, in flight order
      if (u_cpl.c_valid_q) begin
        build_entry :
        assert (u_cpl.c_tm_q == flight_tm[flight_count-1] && (u_cpl.c_tm_q
                || info_rd.cmd_id[0] == (flight_tag[flight_count-1] == tag_t'(watch_q))));
      end

      // Watched tag
      watch_taken :
      assert (picked_q == taken_q[watch_q] && (!acked_q || written_q) && (picked_q || acked_q == written_q));
      if (written_q && !acked_q && picked_q) begin
        watch_written :
        assert (ahead_q < writes_q && !flight_tm[ahead_q[2:0]]
                && flight_tag[ahead_q[2:0]] == tag_t'(watch_q));
      end
      if (u_cpl.ack_valid_q && !u_cpl.ack_q.tm && u_cpl.ack_q.tag == tag_t'(watch_q)) begin
        watch_acked : assert (picked_q && written_q && acked_q);
      end
      if (picked_q && acked_q) begin
        watch_freeing :
        assert (u_cpl.ack_valid_q && !u_cpl.ack_q.tm && u_cpl.ack_q.tag == tag_t'(watch_q));
      end
      writes_range : assert (32'(writes_q) <= FlightDepth);
    end
  end

  // Every taken tag sits in exactly one stage
  for (genvar t = 0; t < NumTags; t++) begin : gen_tag_check
    always_comb begin
      if (rst_ni) begin
        tag_placed : assert (occurrences[t] == 32'(taken_q[t]));
      end
    end
  end

  // Flight queue entries, with the watched one at its place in the write order
  for (genvar k = 0; k < FlightDepth; k++) begin : gen_flight_check
    always_comb begin
      if (rst_ni && k < 32'(flight_count) && !flight_tm[k]) begin
        flight_tag_range : assert (32'(flight_tag[k]) < NumTags);
        if (flight_tag[k] == tag_t'(watch_q)) begin
          watch_flight :
          assert (k < 32'(writes_q) ? written_q && !acked_q && 32'(ahead_q) == k : !written_q);
        end
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : gen_out_check
    always_comb begin
      if (rst_ni && i < 32'(out_count)) begin
        out_entry_owner :
        assert (flight_tm[32'(writes_q)+i] ? out_entry[i].kind == CplTaskMgmt
                : out_entry[i].kind == CplCommand
                  && out_entry[i].cmd_id[0] == (flight_tag[32'(writes_q)+i] == tag_t'(watch_q)));
      end
    end
  end

  // Pending lists hold their count of distinct nodes, ending at the tail
  for (genvar q = 0; q < NumQueues; q++) begin : gen_list_check
    always_comb begin
      if (rst_ni) begin
        list_count :
        assert (32'(u_cpl.u_list.count_q[q]) <= ListLength
                && u_cpl.u_list.count_up_q[q] == u_cpl.u_list.count_q[q] + 1'b1
                && u_cpl.u_list.count_down_q[q] == u_cpl.u_list.count_q[q] - 1'b1);
        if (u_cpl.u_list.advance_q[q]) begin
          list_advance :
          assert (!u_cpl.pop_q && $countones(u_cpl.u_list.advance_q) == 1 && u_cpl.u_list.count_q[q] != '0
                  && u_cpl.u_list.head_q[q] == u_cpl.u_list.popped_tag_q);
        end
        if (u_cpl.u_list.count_q[q] != '0) begin
          list_tail :
          assert (list_node[q][32'(u_cpl.u_list.count_q[q])-1] == u_cpl.u_list.tail_q[q]);
        end
        if (u_cpl.eligible_q[q]) begin
          list_eligible : assert (u_cpl.u_list.count_q[q] != '0 || u_cpl.tm_waiting[q]);
        end
      end
    end

    for (genvar k = 0; k < ListLength; k++) begin : gen_node_check
      always_comb begin
        if (rst_ni && k < 32'(u_cpl.u_list.count_q[q])) begin
          list_info : assert (info_word[list_node[q][k]].cmd_id[0] == (list_node[q][k] == watch_q));
        end
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_free : cover (watch_free);
      cover_write_behind : cover (watch_write && writes_q != '0);
      cover_tm_entry : cover (write_fire && write_entry.kind == CplTaskMgmt && picked_q);
    end
  end

endmodule
