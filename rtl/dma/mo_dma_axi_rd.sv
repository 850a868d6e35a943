// AXI read channels of the DMA: AR arbitration, read ID tables and R routing.
module mo_dma_axi_rd
  import mo_pkg::*;
  import mo_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptor reads
    input  logic         desc_req_valid_i,
    output logic         desc_req_ready_o,
    input  desc_rd_req_t desc_req_i,
    output logic         desc_rsp_valid_o,
    output desc_rd_rsp_t desc_rsp_o,

    // List reads
    input  logic       list_req_valid_i,
    output logic       list_req_ready_o,
    input  list_rd_t   list_req_i,
    output logic       list_beat_valid_o,
    output list_beat_t list_beat_o,
    output logic       list_done_valid_o,
    output list_done_t list_done_o,

    // Data reads
    input  logic       data_req_valid_i,
    output logic       data_req_ready_o,
    input  data_rd_t   data_req_i,
    output logic       data_beat_valid_o,
    output data_beat_t data_beat_o,

    // List read errors
    output logic     err_valid_o,
    input  logic     err_ready_i,
    output dma_err_t err_o,

    // AXI
    output axi_ax_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    input  axi_r_t  r_i,
    input  logic    r_valid_i,
    output logic    r_ready_o
);

  localparam int unsigned MetaIdxWidth = $clog2(MetaReadIds);
  localparam int unsigned DataIdxWidth = $clog2(DataReadIds);
  localparam int unsigned SrcDesc = 0;
  localparam int unsigned SrcList = 1;
  localparam int unsigned SrcData = 2;
  localparam int unsigned NumSrc = 3;

  // META ID TABLE
  typedef struct packed {
    logic                        list;
    logic [PrefetchIdxWidth-1:0] desc_slot;
    tag_t                        tag;
    logic                        group;
    logic [1:0]                  first_slot;
    logic                        first;
  } meta_id_t;

  logic      [ MetaReadIds-1:0] meta_busy_q;
  logic      [ MetaReadIds-1:0] meta_report_q;
  logic      [ MetaReadIds-1:0] meta_err_q;
  logic      [ MetaReadIds-1:0] meta_release_q;
  meta_id_t  [ MetaReadIds-1:0] meta_q;
  logic      [             1:0] meta_beat_q    [MetaReadIds];

  // DATA ID TABLE
  logic      [ DataReadIds-1:0] data_busy_q;
  read_row_t                    data_base_q    [DataReadIds];
  beat_idx_t                    data_beat_q    [DataReadIds];
  logic      [   LaneWidth-1:0] data_lane_q    [DataReadIds];  // first byte in the first beat

  // ID PICK
  logic                         meta_free_any;
  logic      [MetaIdxWidth-1:0] meta_free_idx;
  logic                         data_free_any;
  logic      [DataIdxWidth-1:0] data_free_idx;

  always_comb begin
    meta_free_any = 1'b0;
    meta_free_idx = '0;
    for (int i = MetaReadIds - 1; i >= 0; i--) begin
      if (!meta_busy_q[i]) begin
        meta_free_any = 1'b1;
        meta_free_idx = MetaIdxWidth'(i);
      end
    end
  end

  always_comb begin
    data_free_any = 1'b0;
    data_free_idx = '0;
    for (int i = DataReadIds - 1; i >= 0; i--) begin
      if (!data_busy_q[i]) begin
        data_free_any = 1'b1;
        data_free_idx = DataIdxWidth'(i);
      end
    end
  end

  // AR ARBITRATION
  logic                         ar_valid_q;
  axi_ax_t                      ar_q;
  logic                         ar_free;
  logic                         ar_load;
  logic    [               1:0] lead_q;  // idle AR cycles left
  logic    [        NumSrc-1:0] src_req;
  logic                         arb_valid;
  logic    [        NumSrc-1:0] arb_grant;
  // The one-hot grant is used instead of the index.
  // verilator lint_off UNUSEDSIGNAL
  logic    [$clog2(NumSrc)-1:0] arb_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic    [        NumSrc-1:0] grant;
  logic                         data_first;
  logic                         desc_fire;
  logic                         list_fire;
  logic                         data_fire;

  assign ar_free = !ar_valid_q || ar_ready_i;
  assign ar_load = ar_free && (lead_q == '0);

  assign src_req[SrcDesc] = desc_req_valid_i && meta_free_any;
  assign src_req[SrcList] = list_req_valid_i && meta_free_any;
  assign src_req[SrcData] = data_req_valid_i && data_free_any;

  // Data Out reads take AR ahead of descriptor and list reads, so a read for a new
  // grant never queues behind them. Their own IDs keep them from starving the rest.
  assign data_first = src_req[SrcData];

  // AR stays idle for three cycles after the first read of a Data Out request.
  // Read data of different IDs may interleave beat by beat, and the gap lets the
  // first beats of that read return before any later read is due, so the first
  // 16 packed bytes are not held up when the read starts inside a beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else if (data_fire && data_req_i.first) begin
      lead_q <= 2'd3;
    end else if (lead_q != '0) begin
      lead_q <= lead_q - 1'b1;
    end
  end

  mo_rr_arb #(
      .NumReq(NumSrc)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_req),
      .accept_i   (ar_load && !data_first),
      .valid_o    (arb_valid),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_idx)
  );

  always_comb begin
    grant = '0;
    if (ar_load) begin
      if (data_first) begin
        grant[SrcData] = 1'b1;
      end else if (arb_valid) begin
        grant = arb_grant;
      end
    end
  end

  assign desc_fire        = grant[SrcDesc];
  assign list_fire        = grant[SrcList];
  assign data_fire        = grant[SrcData];
  assign desc_req_ready_o = desc_fire;
  assign list_req_ready_o = list_fire;
  assign data_req_ready_o = data_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= |grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load && |grant) begin
      ar_q.size  <= AxiSize16;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock  <= 1'b0;
      ar_q.cache <= 4'b0011;
      ar_q.prot  <= 3'b000;
      ar_q.qos   <= 4'h0;
      if (desc_fire) begin
        ar_q.id   <= AxiIdWidth'(meta_free_idx);
        ar_q.addr <= desc_req_i.addr;
        ar_q.len  <= 8'(DescBeats - 1);
      end else if (list_fire) begin
        ar_q.id   <= AxiIdWidth'(meta_free_idx);
        ar_q.addr <= list_req_i.addr;
        ar_q.len  <= 8'(list_req_i.beats - 3'd1);
      end else begin
        ar_q.id   <= AxiIdWidth'(MetaReadIds) + data_free_idx;
        ar_q.addr <= {data_req_i.addr[AddrWidth-1:LaneWidth], LaneWidth'(0)};
        ar_q.len  <= 8'(data_req_i.len);
      end
    end
  end

  assign ar_o       = ar_q;
  assign ar_valid_o = ar_valid_q;

  // R STAGE
  logic                      ready_q;
  logic                      r_valid_q;
  logic                      r_data_q;  // r_valid_q of a data read
  axi_r_t                    r_q;
  logic                      r_meta;
  logic   [MetaIdxWidth-1:0] r_meta_idx;
  logic   [DataIdxWidth-1:0] r_data_idx;
  logic                      r_err;
  logic                      r_meta_end;
  logic                      r_data_end;

  // Ready stays low only while reset is asserted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      r_valid_q <= r_valid_i && ready_q;
    end
  end

  // The read buffer row of a data beat is looked up from the incoming ID, so the
  // row leaves this stage as a flip-flop and the Data Out side can compare it at once.
  logic      [DataIdxWidth-1:0] in_data_idx;
  logic                         in_data;
  read_row_t                    in_base;
  beat_idx_t                    in_beat;
  logic      [   LaneWidth-1:0] in_lane;
  read_row_t                    r_row_q;
  logic      [   LaneWidth-1:0] r_lane_q;

  assign in_data_idx = DataIdxWidth'(r_i.id - AxiIdWidth'(MetaReadIds));
  assign in_data = r_valid_i && ready_q && (r_i.id >= AxiIdWidth'(MetaReadIds));

  // The data beat valid is also decoded from the incoming ID, so the ID compare
  // stays off the row flags on the Data Out side.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_data_q <= 1'b0;
    end else begin
      r_data_q <= in_data;
    end
  end

  always_comb begin
    in_base = '0;
    in_beat = '0;
    in_lane = '0;
    for (int i = 0; i < DataReadIds; i++) begin
      if (in_data_idx == DataIdxWidth'(i)) begin
        in_base = data_base_q[i];
        in_beat = data_beat_q[i];
        in_lane = data_lane_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && ready_q) begin
      r_q      <= r_i;
      r_row_q  <= in_base + read_row_t'(in_beat);
      r_lane_q <= (in_beat == '0) ? in_lane : '0;
    end
  end

  assign r_ready_o = ready_q;
  assign r_meta = r_q.id < AxiIdWidth'(MetaReadIds);
  assign r_meta_idx = MetaIdxWidth'(r_q.id);
  assign r_data_idx = DataIdxWidth'(r_q.id - AxiIdWidth'(MetaReadIds));
  assign r_err = r_q.resp[1];
  assign r_meta_end = r_valid_q && r_meta && r_q.last;
  assign r_data_end = r_valid_q && !r_meta && r_q.last;

  // TABLE READS
  // The reads cover only real IDs, so an index past the end reads zero.
  meta_id_t       r_meta_entry;
  logic     [1:0] r_meta_beat;
  logic           r_meta_err;

  always_comb begin
    r_meta_entry = '0;
    r_meta_beat  = '0;
    r_meta_err   = 1'b0;
    for (int i = 0; i < MetaReadIds; i++) begin
      if (r_meta_idx == MetaIdxWidth'(i)) begin
        r_meta_entry = meta_q[i];
        r_meta_beat  = meta_beat_q[i];
        r_meta_err   = meta_err_q[i];
      end
    end
  end


  // ROUTING
  assign desc_rsp_valid_o = r_valid_q && r_meta && !r_meta_entry.list;
  assign desc_rsp_o.slot = r_meta_entry.desc_slot;
  assign desc_rsp_o.beat = r_meta_beat;
  assign desc_rsp_o.data = r_q.data;
  assign desc_rsp_o.err = r_err;

  assign list_beat_valid_o = r_valid_q && r_meta && r_meta_entry.list;
  assign list_beat_o.tag = r_meta_entry.tag;
  assign list_beat_o.slot = {r_meta_entry.group, r_meta_entry.first_slot + r_meta_beat};
  assign list_beat_o.err = r_err;
  assign list_beat_o.entry = entry_t'(r_q.data[EntryWidth-1:0]);

  // The first beat of a data read is shifted down to the chunk's first byte
  // before it is stored, which keeps the byte rotate off the Data Out packer.
  assign data_beat_valid_o = r_data_q;
  assign data_beat_o.row = r_row_q;
  assign data_beat_o.data = r_q.data >> {r_lane_q, 3'b000};
  assign data_beat_o.err = r_err;

  // LIST ERROR REPORT
  // A failed list read keeps its ID until the error is taken, and its done event
  // follows a cycle later, so the tag error reaches recovery before busy falls.
  logic                    report_any;
  logic [MetaIdxWidth-1:0] report_idx;
  logic                    report_fire;

  always_comb begin
    report_any = 1'b0;
    report_idx = '0;
    for (int i = MetaReadIds - 1; i >= 0; i--) begin
      if (meta_report_q[i]) begin
        report_any = 1'b1;
        report_idx = MetaIdxWidth'(i);
      end
    end
  end

  tag_t report_tag;

  always_comb begin
    report_tag = '0;
    for (int i = 0; i < MetaReadIds; i++) begin
      if (report_idx == MetaIdxWidth'(i)) begin
        report_tag = meta_q[i].tag;
      end
    end
  end

  assign err_valid_o = report_any;
  assign err_o.tag   = report_tag;
  assign err_o.code  = ErrAxiList;
  assign err_o.info  = 16'(report_idx);
  assign report_fire = report_any && err_ready_i;

  // LIST DONE
  logic                    release_any;
  logic [MetaIdxWidth-1:0] release_idx;
  logic                    list_ok_end;

  always_comb begin
    release_any = 1'b0;
    release_idx = '0;
    for (int i = MetaReadIds - 1; i >= 0; i--) begin
      if (meta_release_q[i]) begin
        release_any = 1'b1;
        release_idx = MetaIdxWidth'(i);
      end
    end
  end

  // Only the tag and group fields of a released read are used.
  // verilator lint_off UNUSEDSIGNAL
  meta_id_t release_entry;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    release_entry = '0;
    for (int i = 0; i < MetaReadIds; i++) begin
      if (release_idx == MetaIdxWidth'(i)) begin
        release_entry = meta_q[i];
      end
    end
  end

  // A clean list read ends on its last beat, and a failed one a cycle after its report.
  assign list_ok_end = r_meta_end && r_meta_entry.list && !(r_meta_err || r_err);

  always_comb begin
    list_done_valid_o = 1'b0;
    list_done_o       = '0;
    if (list_ok_end) begin
      list_done_valid_o = 1'b1;
      list_done_o.tag   = r_meta_entry.tag;
      list_done_o.group = r_meta_entry.group;
      list_done_o.first = r_meta_entry.first;
    end else if (release_any) begin
      list_done_valid_o = 1'b1;
      list_done_o.tag   = release_entry.tag;
      list_done_o.group = release_entry.group;
      list_done_o.first = release_entry.first;
      list_done_o.err   = 1'b1;
    end
  end

  // META TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_busy_q    <= '0;
      meta_report_q  <= '0;
      meta_err_q     <= '0;
      meta_release_q <= '0;
      for (int i = 0; i < MetaReadIds; i++) begin
        meta_beat_q[i] <= '0;
      end
    end else begin
      if (desc_fire || list_fire) begin
        meta_busy_q[meta_free_idx] <= 1'b1;
        meta_beat_q[meta_free_idx] <= '0;
        meta_err_q[meta_free_idx]  <= 1'b0;
      end
      if (r_valid_q && r_meta) begin
        meta_beat_q[r_meta_idx] <= r_meta_beat + 2'd1;
        if (r_err) begin
          meta_err_q[r_meta_idx] <= 1'b1;
        end
        if (r_q.last) begin
          if (r_meta_entry.list && (r_meta_err || r_err)) begin
            meta_report_q[r_meta_idx] <= 1'b1;
          end else begin
            meta_busy_q[r_meta_idx] <= 1'b0;
          end
        end
      end
      if (report_fire) begin
        meta_report_q[report_idx]  <= 1'b0;
        meta_release_q[report_idx] <= 1'b1;
      end
      // A clean list end takes the done port, so a release waits one cycle then.
      if (release_any && !list_ok_end) begin
        meta_release_q[release_idx] <= 1'b0;
        meta_busy_q[release_idx]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_fire) begin
      meta_q[meta_free_idx]           <= '0;
      meta_q[meta_free_idx].desc_slot <= desc_req_i.slot;
    end else if (list_fire) begin
      meta_q[meta_free_idx].list       <= 1'b1;
      meta_q[meta_free_idx].desc_slot  <= '0;
      meta_q[meta_free_idx].tag        <= list_req_i.tag;
      meta_q[meta_free_idx].group      <= list_req_i.group;
      meta_q[meta_free_idx].first_slot <= list_req_i.first_slot;
      meta_q[meta_free_idx].first      <= list_req_i.first;
    end
  end

  // DATA TABLE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_busy_q <= '0;
      for (int i = 0; i < DataReadIds; i++) begin
        data_beat_q[i] <= '0;
        data_base_q[i] <= '0;
        data_lane_q[i] <= '0;
      end
    end else begin
      if (data_fire) begin
        data_busy_q[data_free_idx] <= 1'b1;
        data_beat_q[data_free_idx] <= '0;
        data_base_q[data_free_idx] <= data_req_i.base;
        data_lane_q[data_free_idx] <= data_req_i.addr[LaneWidth-1:0];
      end
      if (in_data) begin
        data_beat_q[in_data_idx] <= in_beat + 1'b1;
      end
      if (r_data_end) begin
        data_busy_q[r_data_idx] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); ar_stable_a :
  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o));
  r_meta_known_a :
  assert property (r_valid_q && r_meta |-> meta_busy_q[r_meta_idx] && !meta_report_q[r_meta_idx]);
  r_data_known_a :
  assert property (r_valid_q && !r_meta |-> data_busy_q[r_data_idx]);
  r_data_a :
  assert property (r_data_q == (r_valid_q && !r_meta));
  desc_beats_a :
  assert property (r_valid_q && r_meta && !meta_q[r_meta_idx].list
                   |-> r_q.last == (meta_beat_q[r_meta_idx] == 2'd3));
  one_grant_a :
  assert property ($onehot0(grant));
  list_beats_a :
  assert property (list_req_valid_i |-> list_req_i.beats inside {[3'd1 : 3'd4]}
                   && 32'(list_req_i.first_slot) + 32'(list_req_i.beats) <= GroupEntries);
  data_no_4k_a :
  assert property (ar_valid_o |-> (32'(ar_o.addr[11:0]) + 16 * (32'(ar_o.len) + 1)) <= 4096);
`endif

endmodule
