// Link-layer retransmission and credit engine: six units and two buffers on one clock.
module mo_link
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    parameter type axil_req_t = mo_link_pkg::axil_req_t,
    parameter type axil_rsp_t = mo_link_pkg::axil_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Register map
    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,
    output logic      irq_o,

    // Upper transmit stream
    input  logic [WordWidth-1:0] up_tx_data_i,
    input  logic [KeepWidth-1:0] up_tx_keep_i,
    input  logic                 up_tx_last_i,
    input  logic                 up_tx_valid_i,
    output logic                 up_tx_ready_o,

    // Upper receive stream
    output logic [WordWidth-1:0] up_rx_data_o,
    output logic [KeepWidth-1:0] up_rx_keep_o,
    output logic                 up_rx_last_o,
    output logic                 up_rx_valid_o,
    input  logic                 up_rx_ready_i,

    // Upper side run
    output logic up_run_o,
    input  logic up_run_i,

    // PHY transmit
    output logic [WordWidth-1:0] phy_tx_data_o,
    output logic                 phy_tx_ctrl_o,
    output logic                 phy_tx_valid_o,
    input  logic                 phy_tx_ready_i,

    // PHY receive
    input logic [WordWidth-1:0] phy_rx_data_i,
    input logic                 phy_rx_ctrl_i,
    input logic                 phy_rx_err_i,
    input logic                 phy_rx_valid_i
);

  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);
  localparam int unsigned TailWidth = $clog2(Cfg.RxFrames + 1);

  // SETTINGS AND STATE
  link_cfg_t                       cfg;
  logic                            restart;
  link_state_e                     state;
  logic                            session_start;
  logic                            link_down;
  logic                            session_afc;
  down_cause_e                     down_cause;
  credit_t                         peer_buf_size;

  // FRAMER TO SENDER
  logic                            push_valid;
  logic                            push_ready;
  logic         [BufAddrWidth-1:0] push_addr;
  bytes_t                          push_bytes;
  logic                            push_first;
  logic                            push_last;
  logic                            replay_free_valid;
  frame_words_t                    replay_free_words;

  // REPLAY BUFFER
  logic                            replay_wr;
  logic         [BufAddrWidth-1:0] replay_wr_addr;
  logic         [   WordWidth-1:0] replay_wr_data;
  logic                            replay_rd;
  logic         [BufAddrWidth-1:0] replay_rd_addr;
  logic         [   WordWidth-1:0] replay_rd_data;

  // SENDER AND CONTROL
  ctrl_req_t                       ctrl_req;
  logic                            init_sent;
  logic                            init_accepted;
  logic                            nac_sent;
  logic                            afc_sent;
  logic                            tx_busy;
  logic                            protocol_error;
  logic                            replay_limit;
  logic         [             7:0] unacked;
  logic         [             7:0] table_count;
  logic         [             3:0] replays_no_progress;
  credit_t                         credit_left;
  seq_t                            next_seq;
  seq_t                            oldest_seq;

  // RECEIVER
  rx_ctrl_t                        received_ctrl;
  rx_ctrl_t                        rx_ctrl;  // AFCs of another phase removed
  logic                            afc_echoed;
  logic                            commit_valid;
  bytes_t                          commit_bytes;
  logic                            commit_first;
  logic                            commit_last;
  logic         [   TailWidth-1:0] tail_frames;
  logic                            frame_bad;
  logic                            duplicate;
  seq_t                            expected_seq;

  // RECEIVE BUFFER
  logic                            receive_wr;
  logic         [BufAddrWidth-1:0] receive_wr_addr;
  logic         [   WordWidth-1:0] receive_wr_data;
  logic                            receive_rd;
  logic         [BufAddrWidth-1:0] receive_rd_addr;
  logic         [   WordWidth-1:0] receive_rd_data;

  // DELIVERY
  logic                            receive_free_valid;
  credit_t                         receive_free_charge;
  credit_t                         credit_limit;
  logic                            credit_rise;

  // UPPER SIDE RUN
  // Either block may be reset alone. The upper side offers and takes no beat
  // in reset and in the cycle after it, so its run output is sampled here and
  // acted on a cycle late.
  logic                            run_out_q;
  logic                            up_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_out_q <= 1'b0;
      up_run_q  <= 1'b0;
    end else begin
      run_out_q <= 1'b1;
      up_run_q  <= up_run_i;
    end
  end

  assign up_run_o = run_out_q;

  // An INIT counts as sent once the PHY has taken it.
  assign init_accepted = phy_tx_valid_o && phy_tx_ready_i && phy_tx_ctrl_o
      && (phy_tx_data_o[TypeLsb+:8] == TypeInit);

  // EVENTS AND STATUS
  link_events_t ctl_events;
  link_events_t framer_events;
  link_events_t sender_events;
  link_events_t receiver_events;
  link_events_t deliver_events;
  link_events_t events;
  link_status_t status;

  // CREDIT STATUS
  // Both CREDIT fields show kept copies in Down, while the units clear and raise
  // their own values. The limit is also kept in the first cycle of a session,
  // because delivery loads the new limit a cycle later.
  logic    credit_left_hold;
  logic    credit_limit_hold;
  credit_t credit_left_kept_q;
  credit_t credit_limit_kept_q;

  assign credit_left_hold  = (state == LinkDown);
  assign credit_limit_hold = (state == LinkDown) || session_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_left_kept_q  <= '0;
      credit_limit_kept_q <= '0;
    end else begin
      if (!credit_left_hold) begin
        credit_left_kept_q <= credit_left;
      end
      if (!credit_limit_hold) begin
        credit_limit_kept_q <= credit_limit;
      end
    end
  end

  // Each event field has one driving unit, so OR merges them exactly.
  assign events = ctl_events | framer_events | sender_events | receiver_events | deliver_events;

  always_comb begin
    status = '0;
    status.state = state;
    status.down_cause = down_cause;
    status.unacked = unacked;
    status.table_count = table_count;
    status.replays_no_progress = replays_no_progress;
    status.credit_left = credit_left_hold ? credit_left_kept_q : credit_left;
    status.credit_limit = credit_limit_hold ? credit_limit_kept_q : credit_limit;
    status.next_seq = next_seq;
    status.oldest_seq = oldest_seq;
    status.expected_seq = expected_seq;
    status.peer_buf_size = peer_buf_size;
  end

  // REGISTER FILE
  mo_link_regs #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axil_req_i(axil_req_i),
      .axil_rsp_o(axil_rsp_o),
      .cfg_o     (cfg),
      .restart_o (restart),
      .status_i  (status),
      .events_i  (events),
      .irq_o     (irq_o)
  );

  // LINK CONTROL
  always_comb begin
    rx_ctrl = received_ctrl;
    rx_ctrl.afc = afc_echoed;
  end

  mo_link_ctl #(
      .Cfg(Cfg)
  ) u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .restart_i       (restart),
      .state_o         (state),
      .session_o       (session_start),
      .down_o          (link_down),
      .session_afc_o   (session_afc),
      .down_cause_o    (down_cause),
      .peer_buf_size_o (peer_buf_size),
      .afc_echoed_o    (afc_echoed),
      .rx_ctrl_i       (received_ctrl),
      .commit_i        (commit_valid),
      .frame_bad_i     (frame_bad),
      .duplicate_i     (duplicate),
      .expected_seq_i  (expected_seq),
      .credit_limit_i  (credit_limit),
      .credit_rise_i   (credit_rise),
      .ctrl_req_o      (ctrl_req),
      .init_sent_i     (init_sent),
      .init_accepted_i (init_accepted),
      .nac_sent_i      (nac_sent),
      .afc_sent_i      (afc_sent),
      .tx_busy_i       (tx_busy),
      .protocol_error_i(protocol_error),
      .replay_limit_i  (replay_limit),
      .events_o        (ctl_events)
  );

  // TRANSMIT
  mo_link_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .max_payload_i(cfg.max_payload),
      .link_up_i    (state == LinkUp),
      .flush_i      (link_down),
      .run_i        (up_run_q),
      .up_data_i    (up_tx_data_i),
      .up_keep_i    (up_tx_keep_i),
      .up_last_i    (up_tx_last_i),
      .up_valid_i   (up_tx_valid_i),
      .up_ready_o   (up_tx_ready_o),
      .buf_wr_o     (replay_wr),
      .buf_wr_addr_o(replay_wr_addr),
      .buf_wr_data_o(replay_wr_data),
      .push_valid_o (push_valid),
      .push_ready_i (push_ready),
      .push_addr_o  (push_addr),
      .push_bytes_o (push_bytes),
      .push_first_o (push_first),
      .push_last_o  (push_last),
      .free_valid_i (replay_free_valid),
      .free_words_i (replay_free_words),
      .events_o     (framer_events)
  );

  mo_ram_2p #(
      .Width(WordWidth),
      .Depth(Cfg.BufWords)
  ) u_replay_buf (
      .clk_i    (clk_i),
      .rd_req_i (replay_rd),
      .rd_addr_i(replay_rd_addr),
      .rd_data_o(replay_rd_data),
      .wr_req_i (replay_wr),
      .wr_addr_i(replay_wr_addr),
      .wr_data_i(replay_wr_data)
  );

  mo_link_sender #(
      .Cfg(Cfg)
  ) u_sender (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg),
      .state_i              (state),
      .session_i            (session_start),
      .flush_i              (link_down),
      .session_afc_i        (session_afc),
      .push_valid_i         (push_valid),
      .push_ready_o         (push_ready),
      .push_addr_i          (push_addr),
      .push_bytes_i         (push_bytes),
      .push_first_i         (push_first),
      .push_last_i          (push_last),
      .free_valid_o         (replay_free_valid),
      .free_words_o         (replay_free_words),
      .buf_rd_o             (replay_rd),
      .buf_rd_addr_o        (replay_rd_addr),
      .buf_rd_data_i        (replay_rd_data),
      .rx_ctrl_i            (rx_ctrl),
      .ctrl_req_i           (ctrl_req),
      .init_sent_o          (init_sent),
      .nac_sent_o           (nac_sent),
      .afc_sent_o           (afc_sent),
      .phy_data_o           (phy_tx_data_o),
      .phy_ctrl_o           (phy_tx_ctrl_o),
      .phy_valid_o          (phy_tx_valid_o),
      .phy_ready_i          (phy_tx_ready_i),
      .busy_o               (tx_busy),
      .protocol_error_o     (protocol_error),
      .replay_limit_o       (replay_limit),
      .unacked_o            (unacked),
      .table_count_o        (table_count),
      .replays_no_progress_o(replays_no_progress),
      .credit_left_o        (credit_left),
      .next_seq_o           (next_seq),
      .oldest_seq_o         (oldest_seq),
      .events_o             (sender_events)
  );

  // RECEIVE
  mo_link_receiver #(
      .Cfg(Cfg)
  ) u_receiver (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state),
      .session_i     (session_start),
      .flush_i       (link_down),
      .phy_data_i    (phy_rx_data_i),
      .phy_ctrl_i    (phy_rx_ctrl_i),
      .phy_err_i     (phy_rx_err_i),
      .phy_valid_i   (phy_rx_valid_i),
      .buf_wr_o      (receive_wr),
      .buf_wr_addr_o (receive_wr_addr),
      .buf_wr_data_o (receive_wr_data),
      .commit_valid_o(commit_valid),
      .commit_bytes_o(commit_bytes),
      .commit_first_o(commit_first),
      .commit_last_o (commit_last),
      .tail_frames_o (tail_frames),
      .free_valid_i  (receive_free_valid),
      .free_charge_i (receive_free_charge),
      .rx_ctrl_o     (received_ctrl),
      .frame_bad_o   (frame_bad),
      .duplicate_o   (duplicate),
      .expected_seq_o(expected_seq),
      .events_o      (receiver_events)
  );

  mo_ram_2p #(
      .Width(WordWidth),
      .Depth(Cfg.BufWords)
  ) u_receive_buf (
      .clk_i    (clk_i),
      .rd_req_i (receive_rd),
      .rd_addr_i(receive_rd_addr),
      .rd_data_o(receive_rd_data),
      .wr_req_i (receive_wr),
      .wr_addr_i(receive_wr_addr),
      .wr_data_i(receive_wr_data)
  );

  mo_link_deliver #(
      .Cfg(Cfg)
  ) u_deliver (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .session_i     (session_start),
      .flush_i       (link_down),
      .run_i         (up_run_q),
      .commit_valid_i(commit_valid),
      .commit_bytes_i(commit_bytes),
      .commit_first_i(commit_first),
      .commit_last_i (commit_last),
      .tail_frames_i (tail_frames),
      .buf_rd_o      (receive_rd),
      .buf_rd_addr_o (receive_rd_addr),
      .buf_rd_data_i (receive_rd_data),
      .free_valid_o  (receive_free_valid),
      .free_charge_o (receive_free_charge),
      .credit_limit_o(credit_limit),
      .credit_rise_o (credit_rise),
      .up_data_o     (up_rx_data_o),
      .up_keep_o     (up_rx_keep_o),
      .up_last_o     (up_rx_last_o),
      .up_valid_o    (up_rx_valid_o),
      .up_ready_i    (up_rx_ready_i),
      .events_o      (deliver_events)
  );

  // Every frame costs at least MinCharge words, so RxFrames entries cover the buffer.
  if (Cfg.TableDepth > 64 || Cfg.RxFrames * MinCharge < Cfg.BufWords
      || Cfg.BufWords < 2 * MaxFrameWords) begin : gen_bad_cfg
    $error("mo_link: unsupported configuration");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Output streams hold while stalled
  phy_tx_hold_a :
  assert property (phy_tx_valid_o && !phy_tx_ready_i |=> phy_tx_valid_o && $stable(
      phy_tx_data_o
  ) && $stable(
      phy_tx_ctrl_o
  ));

  // A beat may be withdrawn once the upper side is in reset.
  up_rx_hold_a :
  assert property (up_rx_valid_o && !up_rx_ready_i |=> !up_run_q || (up_rx_valid_o && $stable(
      up_rx_data_o
  ) && $stable(
      up_rx_keep_o
  ) && $stable(
      up_rx_last_o
  )));

  // A descriptor offered at link down fits in the table
  discard_bound_a :
  assert property (link_down |-> 32'(table_count) + 32'(push_valid) <= Cfg.TableDepth);

  // Upper side run
  run_out_a :
  assert property (##1 up_run_o);
  run_no_transfer_a :
  assert property (!up_run_q |-> !up_tx_ready_o && !up_rx_valid_o);

  // CREDIT holds in Down
  credit_kept_a :
  assert property (credit_left_hold && $past(
      credit_left_hold
  ) |-> $stable(
      {status.credit_left, status.credit_limit}
  ));
`endif

endmodule
