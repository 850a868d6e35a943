// Receive parser: checks device UPIUs against the per-tag table and routes them.
module mo_rx
  import mo_pkg::*;
  import mo_rx_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic     clk_i,
    input logic     rst_ni,
    // Only the grant limit applies here.
    // verilator lint_off UNUSEDSIGNAL
    input glb_cfg_t glb_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Link receive stream
    input  logic [LinkDataWidth-1:0] link_rx_data_i,
    // Byte validity comes from the header's segment length, so keep is not read.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [LinkKeepWidth-1:0] link_rx_keep_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     link_rx_last_i,
    input  logic                     link_rx_valid_i,
    output logic                     link_rx_ready_o,

    // Link layer running, registered at the top
    input logic run_i,

    // Allocation
    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    input  alloc_t alloc_i,

    // Recovery flags
    input logic [NumTags-1:0] live_i,
    input logic [NumTags-1:0] answered_i,
    input logic [NumTags-1:0] rtt_block_i,

    // Grants to the RTT engine
    output logic                 grant_valid_o,
    input  logic                 grant_ready_i,
    output grant_t               grant_o,
    input  logic                 grant_done_valid_i,
    input  tag_t                 grant_done_tag_i,
    output logic   [NumTags-1:0] grant_held_o,

    // Data In and response buffer hand-over
    output logic       din_hdr_valid_o,
    input  logic       din_hdr_ready_i,
    output din_hdr_t   din_hdr_o,
    output logic       din_beat_valid_o,
    input  logic       din_beat_ready_i,
    output link_beat_t din_beat_o,

    // Events
    output logic     answer_valid_o,
    output answer_t  answer_o,
    output logic     tm_resp_valid_o,
    output tm_resp_t tm_resp_o,
    output logic     tag_err_valid_o,
    output tag_err_t tag_err_o,
    output logic     late_o,
    output logic     err_valid_o,
    output err_ev_t  err_o
);

  localparam int unsigned BeatDepth = 8;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned GrantDepth = 3;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned GrantCountWidth = $clog2(Cfg.GrantsPerTag + 1);

  typedef logic [GrantCountWidth-1:0] grant_count_t;
  typedef logic [$clog2(GrantDepth+1)-1:0] grant_fill_t;
  typedef logic [$clog2(OutDepth+1)-1:0] out_count_t;

  // INPUT SLICE
  logic enable_q;
  logic in_ready;
  logic in_valid;
  rx_beat_t in_beat;
  logic link_fire;
  logic open_q;  // a beat of a packet has been taken from the link, and its last not
  logic cut_start;
  logic cut_q;  // the end of an abandoned packet, until it enters the slice
  logic tap_valid;
  logic tap_ready;
  logic tap_fire;
  rx_beat_t tap_beat;
  logic check_ready;

  // BUFFERS
  logic beat_in_ready;
  logic cmd_push;
  logic cmd_in_ready;
  rx_cmd_t cmd_in;
  logic grant_push;
  logic grant_in_ready;
  grant_t grant_in;
  // Decisions push in their own cycle against ready, so no fill level steers anything.
  // verilator lint_off UNUSEDSIGNAL
  grant_fill_t grant_fill;
  out_count_t hdr_count;
  out_count_t out_count;
  // verilator lint_on UNUSEDSIGNAL

  // TAG STATE
  grant_count_t [NumTags-1:0] grant_count;
  logic [NumTags-1:0] claimed;
  logic claim;
  logic unclaim;

  // ROUTING
  logic hdr_push;
  logic hdr_in_ready;
  din_hdr_t hdr_in;
  logic out_push;
  logic out_in_ready;
  link_beat_t out_in;
  logic out_last_taken;

  // EVENTS
  logic route_late;
  logic route_tm;
  logic route_tm_done;
  tm_resp_t route_tm_rec;
  logic tm_valid_q;
  tm_resp_t tm_q;
  logic route_err;
  err_ev_t route_err_ev;
  logic late_q;
  logic err_valid_q;
  err_ev_t err_q;

  // The stream is refused until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // LINK RUN
  // A packet left open when the link layer stops is closed by a cut beat, which
  // carries no data and ends the packet as cut short. The link is refused until
  // the cut beat is in, so the next beat taken starts a packet. The cut is
  // registered, which keeps the run input off the link ready and costs a cycle.
  // The link layer moves no beat in that cycle, because its run output is still
  // low then.
  assign cut_start = !run_i && open_q;
  assign link_rx_ready_o = in_ready && enable_q && !cut_q;
  assign link_fire = link_rx_valid_i && link_rx_ready_o;
  // The slice sees a link beat only once it is taken, because the link layer
  // withdraws an offered beat when it is reset.
  assign in_valid = cut_q || link_fire;
  assign in_beat = cut_q ?
      '{data: '0, last: 1'b1, cut: 1'b1}
      : '{data: link_rx_data_i, last: link_rx_last_i, cut: 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      cut_q  <= 1'b0;
    end else begin
      if (cut_start) begin
        open_q <= 1'b0;
      end else if (link_fire) begin
        open_q <= !link_rx_last_i;
      end
      if (cut_start) begin
        cut_q <= 1'b1;
      end else if (in_ready) begin
        cut_q <= 1'b0;
      end
    end
  end

  mo_skid #(
      .data_t(rx_beat_t)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_beat),
      .out_valid_o(tap_valid),
      .out_ready_i(tap_ready),
      .out_data_o (tap_beat)
  );

  assign tap_ready = beat_in_ready && check_ready;
  assign tap_fire  = tap_valid && tap_ready;

  // HEADER CHECKS
  mo_rx_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .grant_limit_i  (glb_cfg_i.grant_limit),
      .beat_valid_i   (tap_valid),
      .beat_ready_o   (check_ready),
      .beat_fire_i    (tap_fire),
      .beat_i         (tap_beat),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_i        (alloc_i),
      .live_i         (live_i),
      .answered_i     (answered_i),
      .rtt_block_i    (rtt_block_i),
      .claimed_i      (claimed),
      .grant_count_i  (grant_count),
      .cmd_space_i    (cmd_in_ready),
      .cmd_valid_o    (cmd_push),
      .cmd_o          (cmd_in),
      .grant_space_i  (grant_in_ready),
      .grant_valid_o  (grant_push),
      .grant_o        (grant_in),
      .tm_done_i      (route_tm_done),
      .claim_valid_o  (claim),
      .unclaim_valid_o(unclaim)
  );

  // BUFFERS
  mo_fifo #(
      .data_t(grant_t),
      .Depth (GrantDepth)
  ) u_grant_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_push),
      .in_ready_o (grant_in_ready),
      .in_data_i  (grant_in),
      .out_valid_o(grant_valid_o),
      .out_ready_i(grant_ready_i),
      .out_data_o (grant_o),
      .count_o    (grant_fill)
  );

  // TAG STATE
  mo_rx_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_up_i      (grant_push),
      .grant_up_tag_i  (grant_in.tag),
      .grant_down_i    (grant_done_valid_i),
      .grant_down_tag_i(grant_done_tag_i),
      .grant_count_o   (grant_count),
      .grant_held_o    (grant_held_o),
      .claim_i         (claim),
      .claim_tag_i     (cmd_in.tag),
      .release_i       (answer_valid_o),
      .release_tag_i   (answer_o.tag),
      .unclaim_i       (unclaim),
      .unclaim_tag_i   (cmd_in.tag),
      .claimed_o       (claimed)
  );

  // ROUTING
  // Beats wait in the route while their header is checked, about four cycles behind the tap.
  mo_rx_route #(
      .CmdDepth (CmdDepth),
      .BeatDepth(BeatDepth)
  ) u_route (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_push_i      (cmd_push),
      .cmd_space_o     (cmd_in_ready),
      .cmd_in_i        (cmd_in),
      .beat_push_i     (tap_fire),
      .beat_space_o    (beat_in_ready),
      .beat_in_i       (tap_beat),
      .hdr_valid_o     (hdr_push),
      .hdr_ready_i     (hdr_in_ready),
      .hdr_o           (hdr_in),
      .out_valid_o     (out_push),
      .out_ready_i     (out_in_ready),
      .out_o           (out_in),
      .out_last_taken_i(out_last_taken),
      .answer_valid_o  (answer_valid_o),
      .answer_o        (answer_o),
      .tm_resp_valid_o (route_tm),
      .tm_resp_o       (route_tm_rec),
      .tm_done_o       (route_tm_done),
      .late_o          (route_late),
      .err_valid_o     (route_err),
      .err_o           (route_err_ev)
  );

  // Both slices are two-entry FIFOs rather than skid slices, because the spare
  // entry is written in every cycle. The late push then reaches no data, and the
  // DMA's late ready loads only the output.
  mo_fifo #(
      .data_t(din_hdr_t),
      .Depth (OutDepth)
  ) u_hdr_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hdr_push),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (hdr_in),
      .out_valid_o(din_hdr_valid_o),
      .out_ready_i(din_hdr_ready_i),
      .out_data_o (din_hdr_o),
      .count_o    (hdr_count)
  );

  mo_fifo #(
      .data_t(link_beat_t),
      .Depth (OutDepth)
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(din_beat_valid_o),
      .out_ready_i(din_beat_ready_i),
      .out_data_o (din_beat_o),
      .count_o    (out_count)
  );

  assign out_last_taken = din_beat_valid_o && din_beat_ready_i && din_beat_o.last;

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q      <= 1'b0;
      err_valid_q <= 1'b0;
      tm_valid_q  <= 1'b0;
    end else begin
      late_q      <= route_late;
      err_valid_q <= route_err;
      tm_valid_q  <= route_tm;
    end
  end

  always_ff @(posedge clk_i) begin
    if (route_err) begin
      err_q <= route_err_ev;
    end
    if (route_tm) begin
      tm_q <= route_tm_rec;
    end
  end

  assign late_o = late_q;
  assign tm_resp_valid_o = tm_valid_q;
  assign tm_resp_o = tm_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign tag_err_valid_o = err_valid_q && err_q.tag_valid;
  assign tag_err_o = '{tag: err_q.tag, code: err_q.code};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); grant_stable_a :
  assert property (grant_valid_o && !grant_ready_i |=> $stable(grant_o));
  din_hdr_stable_a :
  assert property (din_hdr_valid_o && !din_hdr_ready_i |=> $stable(din_hdr_o));
  din_beat_stable_a :
  assert property (din_beat_valid_o && !din_beat_ready_i |=> $stable(din_beat_o));
  cmd_room_a :
  assert property (cmd_push |-> cmd_in_ready);
  grant_room_a :
  assert property (grant_push |-> grant_in_ready);
  tm_alone_a :
  assert property (tm_resp_valid_o |-> !err_valid_o && !late_o);

  // Link run
  logic in_mid_q;  // a beat of the packet entering the slice has gone in, and its last not

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_mid_q <= 1'b0;
    end else if (in_valid && in_ready) begin
      in_mid_q <= !in_beat.last;
    end
  end

  running_no_cut_a :
  assert property (run_i && !cut_q |=> !cut_q);
  cut_ends_packet_a :
  assert property (in_valid && in_ready && in_beat.cut |-> in_mid_q);
  cut_refuses_link_a :
  assert property (cut_q |-> !link_rx_ready_o && !open_q);
  cut_after_open_a :
  assert property (cut_start |-> !cut_q);
`endif

endmodule
