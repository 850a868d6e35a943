module mo_link_cov_points
  import mo_link_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input link_events_t events_i,
    input logic         link_down_i,

    // Link control
    input logic        in_init_i,
    input logic        in_up_i,
    input logic        go_down_i,
    input down_cause_e down_cause_i,
    input logic        enter_up_i,
    input logic        up_by_init_i,
    input logic        restart_i,
    input logic        auto_restart_i,
    input logic        init_due_i,
    input logic        nac_due_i,
    input logic        afc_timer_due_i,
    input logic        afc_refresh_due_i,
    input logic        afc_pending_i,
    input logic        nac_pending_i,
    input logic        init_heard_i,

    // Register file
    input logic cause_set_and_clear_i,
    input logic restart_disabled_i,

    // Sender
    input logic tx_busy_i,
    input logic table_held_i,
    input logic afc_outside_i,
    input logic nac_outside_i,
    input logic limit_back_i,
    input logic replay_timer_i,
    input logic replay_start_i,
    input logic replay_refused_i,
    input logic nac_replay_i,
    input logic nac_next_new_i,
    input logic nac_origin_i,
    input logic replay_active_i,
    input logic replay_behind_i,
    input logic credit_blocked_i,
    input logic table_full_i,
    input logic seq_wrap_i,
    input logic limit_wrap_i,

    // Framer
    input logic replay_buf_full_i,

    // Receiver
    input logic close_broken_i,
    input logic close_start_i,
    input logic close_cut_i,
    input logic frame_up_i,
    input logic to_crc_i,
    input logic to_frame_i,
    input logic chk_sym_i,
    input logic chk_broken_i,
    input logic chk_len_ok_i,
    input logic rx_live_i,
    input logic rx_stray_i,
    input logic rx_outside_up_i,
    input logic rx_seq_wrap_i,
    input logic commit_at_flush_i,

    // Delivery
    input logic drop_open_i,
    input logic cut_packet_i,
    input logic skip_no_first_i
);

  // FRAME ERROR KINDS
  // Each kind is known at the close or check stage and counted two stages later.
  logic broken_ctrl_q;
  logic broken_start_q;
  logic crc_q;
  logic symbol_q;
  logic length_q;
  logic room_q;
  logic ctrl_inside_q;
  logic start_inside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broken_ctrl_q  <= 1'b0;
      broken_start_q <= 1'b0;
      crc_q          <= 1'b0;
      symbol_q       <= 1'b0;
      length_q       <= 1'b0;
      room_q         <= 1'b0;
      ctrl_inside_q  <= 1'b0;
      start_inside_q <= 1'b0;
    end else begin
      broken_ctrl_q  <= close_broken_i && !close_start_i && frame_up_i;
      broken_start_q <= close_broken_i && close_start_i && frame_up_i;
      crc_q          <= to_crc_i && !chk_sym_i;
      symbol_q       <= to_crc_i && chk_sym_i;
      length_q       <= to_frame_i && !chk_broken_i && !chk_len_ok_i;
      room_q         <= to_frame_i && !chk_broken_i && chk_len_ok_i;
      ctrl_inside_q  <= broken_ctrl_q && to_frame_i;
      start_inside_q <= broken_start_q && to_frame_i;
    end
  end

  rx_bad_crc_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crc_q && events_i.crc_error);
  rx_symbol_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) symbol_q && events_i.crc_error);
  rx_ctrl_inside_frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctrl_inside_q && events_i.frame_error);
  rx_start_inside_frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_inside_q && events_i.frame_error);
  rx_stray_run_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_live_i && rx_stray_i);
  rx_wrong_length_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) length_q && events_i.frame_error);
  rx_no_room_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) room_q && events_i.frame_error);
  rx_duplicate_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events_i.duplicate);
  rx_seq_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events_i.seq_error);
  rx_ctrl_error_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events_i.ctrl_error);
  rx_frame_outside_up_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_outside_up_i);
  rx_skip_no_first_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_no_first_i);

  rx_seq_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_seq_wrap_i);

  // PROTOCOL ERRORS
  afc_outside_window_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) afc_outside_i);
  nac_outside_window_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nac_outside_i);
  limit_moved_back_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) limit_back_i);

  // LINK STATES
  down_to_init_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events_i.link_init);
  init_to_up_by_init_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_up_i && up_by_init_i);
  init_to_up_by_afc_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter_up_i && !up_by_init_i);
  init_to_down_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go_down_i && in_init_i);
  up_to_down_disabled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go_down_i && in_up_i && down_cause_i == DownDisabled);
  up_to_down_peer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go_down_i && in_up_i && down_cause_i == DownPeer);
  up_to_down_replay_limit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go_down_i && in_up_i && down_cause_i == DownReplay);
  up_to_down_protocol_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go_down_i && in_up_i && down_cause_i == DownProtocol);
  auto_restart_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go_down_i && auto_restart_i);
  restart_ignored_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_i && (in_init_i || in_up_i));
  init_heard_in_up_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) init_heard_i && in_up_i);

  restart_disabled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_disabled_i);
  cause_set_and_clear_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cause_set_and_clear_i);

  // TIMERS
  afc_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) afc_timer_due_i);
  afc_refresh_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) afc_refresh_due_i);
  nac_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nac_due_i);
  replay_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_timer_i);
  init_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) init_due_i);

  // REPLAY
  replay_by_nac_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_start_i && nac_replay_i);
  replay_by_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_start_i && !nac_replay_i);
  nac_restarts_replay_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    replay_start_i && nac_replay_i && replay_active_i);
  nac_and_timer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nac_replay_i && replay_timer_i);
  nac_replay_origin_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nac_origin_i);
  nac_next_new_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) nac_next_new_i);
  afc_overtakes_replay_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_active_i && replay_behind_i);
  replay_limit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_refused_i);

  // TRANSMIT LIMITS
  credit_blocked_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) credit_blocked_i);
  table_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_full_i);
  replay_buffer_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) replay_buf_full_i);
  seq_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_wrap_i);

  limit_wrap_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) limit_wrap_i);

  // FLUSH
  flush_frame_table_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) link_down_i && table_held_i);
  flush_tx_packet_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) events_i.tx_discard_packet);
  flush_tx_frame_open_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) link_down_i && tx_busy_i);
  flush_ctrl_pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go_down_i && (afc_pending_i || nac_pending_i));
  flush_rx_frame_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_cut_i);
  flush_rx_open_packet_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_open_i);
  flush_rx_cut_upper_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_packet_i);
  commit_at_flush_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_at_flush_i);
endmodule

bind mo_link mo_link_cov_points u_cov_points (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .events_i(events),
    .link_down_i(link_down),
    .in_init_i(u_ctl.in_init),
    .in_up_i(u_ctl.in_up),
    .go_down_i(u_ctl.go_down),
    .down_cause_i(u_ctl.down_cause),
    .enter_up_i(u_ctl.enter_up),
    .up_by_init_i(u_ctl.hear && rx_ctrl.heard),
    .restart_i(restart),
    .auto_restart_i(cfg.auto_restart),
    .init_due_i(u_ctl.init_due),
    .nac_due_i(u_ctl.nac_due),
    .afc_timer_due_i(u_ctl.timer_due && u_ctl.in_up),
    .afc_refresh_due_i(u_ctl.refresh_due && u_ctl.in_up),
    .afc_pending_i(u_ctl.afc_pending_q),
    .nac_pending_i(u_ctl.nac_pending_q),
    .init_heard_i(rx_ctrl.init && rx_ctrl.heard),
    .cause_set_and_clear_i(|(u_regs.cause_set & u_regs.cause_clear)),
    .restart_disabled_i(u_regs.wr_go && u_regs.wr_addr_q == RegCtrl && u_regs.ctrl_value[2]
                        && !u_regs.ctrl_value[0]),
    .tx_busy_i(tx_busy),
    .table_held_i(u_sender.count_q != '0),
    .afc_outside_i(u_sender.link_up && u_sender.rx_afc_q && !u_sender.afc_window_ok),
    .nac_outside_i(u_sender.link_up && u_sender.rx_nac_q && !u_sender.nac_ok),
    .limit_back_i     (u_sender.link_up && u_sender.rx_afc_q && u_sender.afc_window_ok
                       && u_sender.limit_back),
    .replay_timer_i(u_sender.timer_expired),
    .replay_start_i(u_sender.replay_start),
    .replay_refused_i(u_sender.replay_refused),
    .nac_replay_i(u_sender.nac_replay),
    .nac_next_new_i(u_sender.nac_ok && u_sender.rx_seq_q == u_sender.next_new_q),
    .nac_origin_i     (u_sender.nac_ok && u_sender.replay_active_q
                       && u_sender.rx_seq_q == u_sender.replay_origin_q
                       && u_sender.rx_seq_q != u_sender.next_new_q),
    .replay_active_i(u_sender.replay_active_q),
    .replay_behind_i(u_sender.replay_behind),
    .credit_blocked_i (u_sender.boundary && !u_sender.init_wanted && !u_sender.nac_wanted
                       && !u_sender.afc_wanted && !u_sender.replay_active_q && u_sender.link_up
                       && u_sender.afc_seen_q && u_sender.look_fresh && !u_sender.take_new),
    .table_full_i(table_count == 8'(Cfg.TableDepth)),
    .seq_wrap_i(u_sender.take_new && u_sender.next_new_q == '1),
    .limit_wrap_i(u_sender.afc_ok && u_sender.afc_seen_q && u_sender.rx_limit_q < u_sender.limit_q),
    .replay_buf_full_i(u_framer.full && up_tx_valid_i),
    .close_broken_i(u_receiver.close_broken),
    .close_start_i(u_receiver.dec_start_q),
    .close_cut_i(u_receiver.close_cut),
    .frame_up_i(u_receiver.frame_up_q),
    .to_crc_i(u_receiver.to_crc),
    .to_frame_i(u_receiver.to_frame),
    .chk_sym_i(u_receiver.chk_sym_q),
    .chk_broken_i(u_receiver.chk_broken_q),
    .chk_len_ok_i(u_receiver.chk_len_ok_q),
    .rx_live_i(u_receiver.live),
    .rx_stray_i(u_receiver.res_stray_q),
    .rx_outside_up_i(u_receiver.to_discard && !u_receiver.chk_cut_q),
    .rx_seq_wrap_i(u_receiver.commit_fire && u_receiver.expected_q == '1),
    .commit_at_flush_i(u_receiver.res_commit_q && u_receiver.flush_i),
    .drop_open_i(u_deliver.drop_open),
    .cut_packet_i(u_deliver.zero_needed),
    .skip_no_first_i(u_deliver.skip_mark)
);
