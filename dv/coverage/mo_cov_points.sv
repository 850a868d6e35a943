module mo_cov_points #(
    parameter int unsigned NumQueues = 32,
    parameter type axi_req_t = mo_pkg::axi_req_t,
    parameter type axi_rsp_t = mo_pkg::axi_rsp_t
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input axi_req_t                 axi_req_i,
    input axi_rsp_t                 axi_rsp_i,
    input logic     [NumQueues-1:0] irq_i,
    input logic     [         63:0] tx_data_i,
    input logic                     tx_last_i,
    input logic                     tx_valid_i,
    input logic                     tx_ready_i,
    input logic     [         63:0] rx_data_i,
    input logic                     rx_last_i,
    input logic                     rx_valid_i,
    input logic                     rx_ready_i
);
  localparam int unsigned HeaderBeats = 4;
  localparam int unsigned MaxOutstanding = 16;
  localparam logic [31:0] MaxTransferBytes = 32'h0200_0000;
  localparam logic [7:0] TypeNopOut = 8'h00;
  localparam logic [7:0] TypeCommand = 8'h01;
  localparam logic [7:0] TypeDataOut = 8'h02;
  localparam logic [7:0] TypeTmRequest = 8'h04;
  localparam logic [7:0] TypeQueryRequest = 8'h06;
  localparam logic [7:0] TypeDataIn = 8'h22;
  localparam logic [7:0] TypeRtt = 8'h31;

  logic        rx_fire;
  logic        tx_fire;
  logic [31:0] rx_beat_q;
  logic [ 7:0] rx_type_q;
  logic [ 7:0] rx_type_prev_q;
  logic [31:0] rx_seg_len_q;
  logic [31:0] rx_beats_due;
  logic [31:0] rx_offset_q;
  logic [31:0] tx_seg_len_q;
  logic [31:0] tx_offset_q;
  logic [31:0] tx_beats_due;
  logic [31:0] tx_beat_q;
  logic [ 7:0] tx_type_q;
  logic [ 7:0] tx_type_prev_q;
  logic [ 7:0] rx_type_now;
  logic [ 7:0] tx_type_now;
  logic [ 4:0] reads_q;
  logic [ 4:0] writes_q;
  logic        busy_at_reset_q = 1'b0;
  logic        in_reset_q;

  assign rx_fire = rx_valid_i && rx_ready_i;
  assign tx_fire = tx_valid_i && tx_ready_i;
  assign rx_type_now = rx_beat_q == 0 ? rx_data_i[7:0] : rx_type_q;
  assign tx_type_now = tx_beat_q == 0 ? tx_data_i[7:0] : tx_type_q;
  assign rx_beats_due = HeaderBeats + (rx_seg_len_q + 32'd7) / 32'd8;
  assign tx_beats_due = HeaderBeats + (tx_seg_len_q + 32'd7) / 32'd8;

  // STREAM TRACKING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_beat_q      <= '0;
      rx_type_q      <= '0;
      rx_type_prev_q <= 8'hFF;
      rx_seg_len_q   <= '0;
      rx_offset_q    <= '0;
      tx_beat_q      <= '0;
      tx_seg_len_q   <= '0;
      tx_offset_q    <= '0;
      tx_type_q      <= '0;
      tx_type_prev_q <= 8'hFF;
    end else begin
      if (rx_fire) begin
        if (rx_beat_q == 0) rx_type_q <= rx_data_i[7:0];
        if (rx_beat_q == 1) rx_seg_len_q <= rx_data_i[31:0];
        if (rx_beat_q == 2) rx_offset_q <= rx_data_i[31:0];
        rx_beat_q <= rx_last_i ? '0 : rx_beat_q + 1;
        if (rx_last_i) rx_type_prev_q <= rx_type_now;
      end
      if (tx_fire) begin
        if (tx_beat_q == 0) tx_type_q <= tx_data_i[7:0];
        if (tx_beat_q == 1) tx_seg_len_q <= tx_data_i[31:0];
        if (tx_beat_q == 2) tx_offset_q <= tx_data_i[31:0];
        tx_beat_q <= tx_last_i ? '0 : tx_beat_q + 1;
        if (tx_last_i) tx_type_prev_q <= tx_type_now;
      end
    end
  end

  // AXI OUTSTANDING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q <= reads_q + 5'(axi_req_i.ar_valid && axi_rsp_i.ar_ready)
                 - 5'(axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last);
      writes_q <= writes_q + 5'(axi_req_i.aw_valid && axi_rsp_i.aw_ready)
                  - 5'(axi_rsp_i.b_valid && axi_req_i.b_ready);
    end
  end

  // The count registers clear with reset, so whether traffic was open is
  // held in a register outside the reset. It starts clear, because the counts
  // hold random values until the first reset and would otherwise count the
  // first reset of every test as one under traffic.
  always_ff @(posedge clk_i) begin
    in_reset_q <= !rst_ni;
    if (rst_ni) busy_at_reset_q <= reads_q != 0 || writes_q != 0;
  end

  // COVER POINTS
  rx_header_cut_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rx_fire && rx_last_i && rx_beat_q + 1 < HeaderBeats);
  rx_data_cut_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rx_fire && rx_last_i && rx_beat_q + 1 >= HeaderBeats && rx_beat_q + 1 < rx_beats_due);
  rx_overrun_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rx_fire && rx_last_i && rx_beat_q + 1 > rx_beats_due);
  rx_rtt_back_to_back_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rx_fire && rx_last_i && rx_type_now == TypeRtt && rx_type_prev_q == TypeRtt);
  rx_stall_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_i && !rx_ready_i);
  tx_stall_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_valid_i && !tx_ready_i);
  tx_command_after_dout_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_fire && tx_beat_q == 0 && tx_data_i[7:0] == TypeCommand && tx_type_prev_q == TypeDataOut);
  tx_tm_request_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_fire && tx_beat_q == 0 && tx_data_i[7:0] == TypeTmRequest);
  tx_query_request_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_fire && tx_beat_q == 0 && tx_data_i[7:0] == TypeQueryRequest);
  tx_nop_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_fire && tx_beat_q == 0 && tx_data_i[7:0] == TypeNopOut);
  tx_command_no_data_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_fire && tx_beat_q == 1 && tx_type_q == TypeCommand && tx_data_i[63:32] == '0);
  rx_data_in_32mib_end_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rx_fire && rx_last_i && rx_type_q == TypeDataIn && rx_beat_q + 1 == rx_beats_due && rx_seg_len_q != 0
    && rx_offset_q + rx_seg_len_q == MaxTransferBytes);
  tx_data_out_32mib_end_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tx_fire && tx_last_i && tx_type_q == TypeDataOut && tx_beat_q + 1 == tx_beats_due && tx_seg_len_q != 0
    && tx_offset_q + tx_seg_len_q == MaxTransferBytes);
  axi_reads_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reads_q == 5'(MaxOutstanding));
  axi_writes_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) writes_q == 5'(MaxOutstanding));
  axi_read_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.resp != 2'b00);
  axi_write_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid && axi_req_i.b_ready && axi_rsp_i.b.resp != 2'b00);
  irq_upper_queue_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |irq_i[NumQueues-1:1]);
  reset_mid_traffic_c :
  cover property (@(posedge clk_i) rst_ni && in_reset_q && busy_at_reset_q);
endmodule

bind mo_ufshc mo_cov_points #(
    .NumQueues(Cfg.NumQueues),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
) u_cov_points (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .axi_req_i (axi_req_o),
    .axi_rsp_i (axi_rsp_i),
    .irq_i     (irq_o),
    .tx_data_i (link_tx_data_o),
    .tx_last_i (link_tx_last_o),
    .tx_valid_i(link_tx_valid_o),
    .tx_ready_i(link_tx_ready_i),
    .rx_data_i (link_rx_data_i),
    .rx_last_i (link_rx_last_i),
    .rx_valid_i(link_rx_valid_i),
    .rx_ready_i(link_rx_ready_o)
);
