// AXI write channels of the DMA: data bursts and completion entries, write ID table and B routing.
module mo_dma_axi_wr
  import mo_pkg::*;
  import mo_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Data bursts, whole burst already buffered
    input  logic     burst_valid_i,
    output logic     burst_ready_o,
    input  data_wr_t burst_i,
    input  logic     beat_valid_i,
    output logic     beat_ready_o,
    input  wr_beat_t beat_i,

    // Completion entries
    input  logic        cpl_wr_valid_i,
    output logic        cpl_wr_ready_o,
    input  cpl_wr_req_t cpl_wr_i,
    output logic        cpl_ack_valid_o,
    output logic        cpl_ack_err_o,

    // Data write acknowledged
    output logic done_valid_o,
    output tag_t done_tag_o,

    // Data write errors
    output logic     dead_valid_o,
    output tag_t     dead_tag_o,
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output dma_err_t err_o,

    // AXI
    output axi_ax_t aw_o,
    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_w_t  w_o,
    output logic    w_valid_o,
    input  logic    w_ready_i,
    input  axi_b_t  b_i,
    input  logic    b_valid_i,
    output logic    b_ready_o
);

  localparam int unsigned IdIdxWidth = $clog2(DataWriteIds);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned CplPassLimit = 8;  // data bursts taken ahead of a waiting entry
  localparam int unsigned BurstDepth = 16;

  typedef struct packed {
    logic      cpl;
    beat_idx_t len;
  } w_order_t;

  // Occupancy is not needed, each queue's own ready throttles it.
  // verilator lint_off UNUSEDSIGNAL
  logic        [                     1:0] cpl_count;
  logic        [                     2:0] order_count;
  logic        [                     2:0] cplw_count;
  logic        [$clog2(BurstDepth+1)-1:0] burst_count;
  // verilator lint_on UNUSEDSIGNAL

  // COMPLETION QUEUE
  logic                                   cpl_valid;
  logic                                   cpl_pop;
  cpl_wr_req_t                            cpl_head;

  mo_fifo #(
      .data_t(cpl_wr_req_t),
      .Depth (2)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_wr_valid_i),
      .in_ready_o (cpl_wr_ready_o),
      .in_data_i  (cpl_wr_i),
      .out_valid_o(cpl_valid),
      .out_ready_i(cpl_pop),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  // BURST QUEUE
  // Bursts are taken here before they have a write ID. A run of answers can
  // hold every ID for a whole write latency, and the response buffer bursts
  // must not back up into the receive parser, where an RTT would wait behind
  // them.
  logic     burst_valid;
  logic     burst_pop;
  data_wr_t burst_head;

  mo_fifo #(
      .data_t(data_wr_t),
      .Depth (BurstDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_i),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  // WRITE ID TABLE
  logic [DataWriteIds-1:0] id_busy_q;
  logic [DataWriteIds-1:0] id_report_q;
  logic [DataWriteIds-1:0] id_release_q;
  tag_t                    id_tag_q     [DataWriteIds];
  logic                    id_free_any;
  logic [  IdIdxWidth-1:0] id_free_idx;

  always_comb begin
    id_free_any = 1'b0;
    id_free_idx = '0;
    for (int i = DataWriteIds - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free_any = 1'b1;
        id_free_idx = IdIdxWidth'(i);
      end
    end
  end

  // AW ISSUE
  logic                    aw_room;
  logic                    order_ready;
  logic                    order_push;
  w_order_t                order_in;
  logic                    cplw_ready;
  logic                    cpl_can;
  logic                    burst_can;
  logic                    cpl_turn;
  logic                    take_cpl;
  logic                    take_burst;
  logic     [         3:0] cpl_passed_q;

  // Completion entries share one ID, so the total is capped separately.
  logic     [AxiIdWidth:0] flight_q;
  logic                    flight_room;

  assign flight_room = 32'(flight_q) < NumAxiIds;
  assign cpl_can = aw_room && flight_room && cpl_valid && order_ready && cplw_ready;
  assign burst_can = aw_room && flight_room && burst_valid && id_free_any && order_ready;

  // Data and response buffer bursts go ahead of completion entries, because an
  // entry only waits in the completion writer. An entry passed over
  // CplPassLimit times takes the next turn.
  assign cpl_turn = cpl_passed_q == 4'(CplPassLimit);
  assign take_cpl = cpl_can && (!burst_can || cpl_turn);
  assign take_burst = burst_can && !take_cpl;
  assign cpl_pop = take_cpl;
  assign burst_pop = take_burst;
  assign order_push = take_cpl || take_burst;
  assign order_in.cpl = take_cpl;
  assign order_in.len = take_cpl ? '0 : burst_head.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_passed_q <= '0;
    end else if (take_cpl) begin
      cpl_passed_q <= '0;
    end else if (take_burst && cpl_valid) begin
      cpl_passed_q <= cpl_passed_q + 1'b1;
    end
  end

  // AW OUTPUT SLOTS
  // Two slots with their own pointers, as on W, so the AW ready moves only the
  // read side and never reaches the burst handshake of the Data In path.
  axi_ax_t       aw_slot_q   [2];
  logic    [1:0] aw_full_q;
  logic          aw_wr_sel_q;
  logic          aw_rd_sel_q;
  logic          aw_pop;

  assign aw_room    = !aw_full_q[aw_wr_sel_q];
  assign aw_valid_o = aw_full_q[aw_rd_sel_q];
  assign aw_o       = aw_slot_q[aw_rd_sel_q];
  assign aw_pop     = aw_valid_o && aw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q   <= '0;
      aw_wr_sel_q <= 1'b0;
      aw_rd_sel_q <= 1'b0;
    end else begin
      if (order_push) begin
        aw_full_q[aw_wr_sel_q] <= 1'b1;
        aw_wr_sel_q            <= !aw_wr_sel_q;
      end
      if (aw_pop) begin
        aw_full_q[aw_rd_sel_q] <= 1'b0;
        aw_rd_sel_q            <= !aw_rd_sel_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      aw_slot_q[aw_wr_sel_q].size  <= AxiSize16;
      aw_slot_q[aw_wr_sel_q].burst <= AxiBurstIncr;
      aw_slot_q[aw_wr_sel_q].lock  <= 1'b0;
      aw_slot_q[aw_wr_sel_q].cache <= 4'b0011;
      aw_slot_q[aw_wr_sel_q].prot  <= 3'b000;
      aw_slot_q[aw_wr_sel_q].qos   <= 4'h0;
      if (take_cpl) begin
        aw_slot_q[aw_wr_sel_q].id   <= CplWriteId;
        aw_slot_q[aw_wr_sel_q].addr <= {cpl_head.addr[AddrWidth-1:LaneWidth], LaneWidth'(0)};
        aw_slot_q[aw_wr_sel_q].len  <= 8'd0;
      end else begin
        aw_slot_q[aw_wr_sel_q].id   <= id_free_idx;
        aw_slot_q[aw_wr_sel_q].addr <= {burst_head.addr[AddrWidth-1:LaneWidth], LaneWidth'(0)};
        aw_slot_q[aw_wr_sel_q].len  <= 8'(burst_head.len);
      end
    end
  end

  // W ORDER
  logic                        order_valid;
  logic                        order_pop;
  w_order_t                    order_head;
  logic                        cplw_valid;
  logic                        cplw_pop;
  logic     [AxiDataWidth-1:0] cplw_data;

  mo_fifo #(
      .data_t(w_order_t),
      .Depth (OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  mo_fifo #(
      .data_t(logic [AxiDataWidth-1:0]),
      .Depth (OrderDepth)
  ) u_cplw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take_cpl),
      .in_ready_o (cplw_ready),
      .in_data_i  (cpl_head.data),
      .out_valid_o(cplw_valid),
      .out_ready_i(cplw_pop),
      .out_data_o (cplw_data),
      .count_o    (cplw_count)
  );

  // W BEATS
  beat_idx_t w_count_q;
  logic      w_in_valid;
  logic      w_in_ready;
  axi_w_t    w_in;
  logic      w_fire;
  logic      w_last;

  assign w_last       = order_head.cpl || (w_count_q == order_head.len);
  assign w_in_valid   = order_valid && (order_head.cpl ? cplw_valid : beat_valid_i);
  assign w_fire       = w_in_valid && w_in_ready;
  assign order_pop    = w_fire && w_last;
  assign cplw_pop     = w_fire && order_head.cpl;
  assign beat_ready_o = order_valid && !order_head.cpl && w_in_ready;

  always_comb begin
    w_in.last = w_last;
    if (order_head.cpl) begin
      w_in.data = cplw_data;
      w_in.strb = '1;
    end else begin
      w_in.data = beat_i.data;
      w_in.strb = beat_i.strb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_fire) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  // W OUTPUT SLOTS
  // Two slots with their own pointers stand in for a skid buffer, so the port's
  // ready only moves the read side and never fans out to the data registers.
  wr_beat_t       w_slot_q   [2];
  logic     [1:0] w_last_q;
  logic     [1:0] w_full_q;
  logic           w_wr_sel_q;
  logic           w_rd_sel_q;
  logic           w_push;
  logic           w_pop;

  assign w_in_ready = !w_full_q[w_wr_sel_q];
  assign w_push     = w_in_valid && w_in_ready;
  assign w_valid_o  = w_full_q[w_rd_sel_q];
  assign w_o.data   = w_slot_q[w_rd_sel_q].data;
  assign w_o.strb   = w_slot_q[w_rd_sel_q].strb;
  assign w_o.last   = w_last_q[w_rd_sel_q];
  assign w_pop      = w_valid_o && w_ready_i;

  // The last flags are reset, because the port shows them before the first beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_full_q   <= '0;
      w_last_q   <= '0;
      w_wr_sel_q <= 1'b0;
      w_rd_sel_q <= 1'b0;
    end else begin
      if (w_push) begin
        w_full_q[w_wr_sel_q] <= 1'b1;
        w_last_q[w_wr_sel_q] <= w_in.last;
        w_wr_sel_q           <= !w_wr_sel_q;
      end
      if (w_pop) begin
        w_full_q[w_rd_sel_q] <= 1'b0;
        w_rd_sel_q           <= !w_rd_sel_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_push) begin
      w_slot_q[w_wr_sel_q].data <= w_in.data;
      w_slot_q[w_wr_sel_q].strb <= w_in.strb;
    end
  end

  // B ROUTING
  // The response is registered before it is routed, because its ID feeds the
  // tag lookup and the per-tag busy counts.
  logic                    ready_q;
  logic                    b_valid_q;
  axi_b_t                  b_q;
  logic                    b_fire;
  logic                    b_cpl;
  logic                    b_err;
  logic   [IdIdxWidth-1:0] b_idx;
  logic                    cpl_ack_q;
  logic                    cpl_err_q;

  // Ready stays low only while reset is asserted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      b_valid_q <= b_valid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i && ready_q) begin
      b_q <= b_i;
    end
  end

  assign b_ready_o = ready_q;
  assign b_fire    = b_valid_q;
  assign b_cpl     = b_q.id == CplWriteId;
  assign b_err     = b_q.resp[1];
  assign b_idx     = IdIdxWidth'(b_q.id);

  // Both outcomes of the count are formed ahead, because the AW ready feeds
  // order_push late in the cycle.
  logic [AxiIdWidth:0] flight_after_b;
  logic [AxiIdWidth:0] flight_after_push;

  assign flight_after_b    = flight_q - (AxiIdWidth + 1)'(b_fire);
  assign flight_after_push = flight_q + (AxiIdWidth + 1)'(!b_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= order_push ? flight_after_push : flight_after_b;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_ack_q <= 1'b0;
      cpl_err_q <= 1'b0;
    end else begin
      cpl_ack_q <= b_fire && b_cpl;
      cpl_err_q <= b_fire && b_cpl && b_err;
    end
  end

  assign cpl_ack_valid_o = cpl_ack_q;
  assign cpl_ack_err_o   = cpl_err_q;

  // ERROR REPORT
  // A failed write keeps its ID until the error is taken and acknowledges a
  // cycle later, so the tag error reaches recovery before busy falls.
  logic                  report_any;
  logic [IdIdxWidth-1:0] report_idx;
  logic                  report_fire;
  logic                  release_any;
  logic [IdIdxWidth-1:0] release_idx;
  logic                  b_ok_data;

  always_comb begin
    report_any  = 1'b0;
    report_idx  = '0;
    release_any = 1'b0;
    release_idx = '0;
    for (int i = DataWriteIds - 1; i >= 0; i--) begin
      if (id_report_q[i]) begin
        report_any = 1'b1;
        report_idx = IdIdxWidth'(i);
      end
      if (id_release_q[i]) begin
        release_any = 1'b1;
        release_idx = IdIdxWidth'(i);
      end
    end
  end

  // TAG LOOKUP
  // The reads cover only real IDs, so the completion ID reads tag zero.
  tag_t b_tag;
  tag_t report_tag;
  tag_t release_tag;

  always_comb begin
    b_tag       = '0;
    report_tag  = '0;
    release_tag = '0;
    for (int i = 0; i < DataWriteIds; i++) begin
      if (b_idx == IdIdxWidth'(i)) begin
        b_tag = id_tag_q[i];
      end
      if (report_idx == IdIdxWidth'(i)) begin
        report_tag = id_tag_q[i];
      end
      if (release_idx == IdIdxWidth'(i)) begin
        release_tag = id_tag_q[i];
      end
    end
  end

  assign err_valid_o  = report_any;
  assign err_o.tag    = report_tag;
  assign err_o.code   = ErrAxiData;
  assign err_o.info   = 16'(report_idx);
  assign report_fire  = report_any && err_ready_i;
  assign dead_valid_o = b_fire && !b_cpl && b_err;
  assign dead_tag_o   = b_tag;

  assign b_ok_data    = b_fire && !b_cpl && !b_err;
  assign done_valid_o = b_ok_data || release_any;
  assign done_tag_o   = b_ok_data ? b_tag : release_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q    <= '0;
      id_report_q  <= '0;
      id_release_q <= '0;
      for (int i = 0; i < DataWriteIds; i++) begin
        id_tag_q[i] <= '0;
      end
    end else begin
      if (take_burst) begin
        id_busy_q[id_free_idx] <= 1'b1;
        id_tag_q[id_free_idx]  <= burst_head.tag;
      end
      if (b_ok_data) begin
        id_busy_q[b_idx] <= 1'b0;
      end
      if (b_fire && !b_cpl && b_err) begin
        id_report_q[b_idx] <= 1'b1;
      end
      if (report_fire) begin
        id_report_q[report_idx]  <= 1'b0;
        id_release_q[report_idx] <= 1'b1;
      end
      // A clean acknowledgement takes the done port, so a release waits then.
      if (release_any && !b_ok_data) begin
        id_release_q[release_idx] <= 1'b0;
        id_busy_q[release_idx]    <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); flight_range_a :
  assert property (32'(flight_q) <= NumAxiIds);
  aw_stable_a :
  assert property (aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_o));
  b_known_a :
  assert property (b_fire && !b_cpl |-> id_busy_q[b_idx] && !id_report_q[b_idx]
                   && !id_release_q[b_idx]);
  aw_no_4k_a :
  assert property (aw_valid_o |-> (32'(aw_o.addr[11:0]) + 16 * (32'(aw_o.len) + 1)) <= 4096);
  w_stable_a :
  assert property (w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o));
  w_slots_a :
  assert property (w_full_q == 2'b11 |-> w_wr_sel_q == w_rd_sel_q);
  aw_slots_a :
  assert property (aw_full_q == 2'b11 |-> aw_wr_sel_q == aw_rd_sel_q);
  cpl_wait_a :
  assert property (32'(cpl_passed_q) <= CplPassLimit);
  burst_stable_a :
  assert property (burst_valid_i && !burst_ready_o |=> burst_valid_i && $stable(burst_i));
`endif

endmodule
