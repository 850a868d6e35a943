// Simulation checks of the three proved link properties, bound into every link block.
module mo_link_fv_props
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords)
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e state_i,
    input logic        session_i,
    input logic        flush_i,
    input logic        session_afc_i,
    input rx_ctrl_t    rx_ctrl_i,

    // Receive side
    input logic    [WordWidth-1:0] phy_rx_data_i,
    input logic                    phy_rx_ctrl_i,
    input logic                    phy_rx_err_i,
    input logic                    phy_rx_valid_i,
    input logic                    commit_valid_i,
    input bytes_t                  commit_bytes_i,
    input logic                    commit_first_i,
    input logic                    commit_last_i,
    input seq_t                    expected_seq_i,
    input logic                    receive_free_valid_i,
    input credit_t                 receive_free_charge_i,

    // Transmit side
    input logic         [   WordWidth-1:0] phy_tx_data_i,
    input logic                            phy_tx_ctrl_i,
    input logic                            phy_tx_valid_i,
    input logic                            phy_tx_ready_i,
    input logic                            replay_wr_i,
    input logic         [BufAddrWidth-1:0] replay_wr_addr_i,
    input logic                            push_valid_i,
    input logic                            push_ready_i,
    input logic         [BufAddrWidth-1:0] push_addr_i,
    input bytes_t                          push_bytes_i,
    input logic                            rewind_i,
    input logic         [BufAddrWidth-1:0] rewind_addr_i,
    input frame_words_t                    rewind_words_i,
    input logic                            replay_free_valid_i,
    input frame_words_t                    replay_free_words_i,
    input logic                            replay_rd_i,
    input logic         [BufAddrWidth-1:0] replay_rd_addr_i
);

  // Every word of the replay buffer is followed at once.
  logic [Cfg.BufWords-1:0][BufAddrWidth-1:0] every_word;

  for (genvar w = 0; w < Cfg.BufWords; w++) begin : gen_word
    assign every_word[w] = BufAddrWidth'(w);
  end

  // RECEIVE ORDER
  mo_link_fv_order_check #(
      .Cfg(Cfg)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state_i),
      .session_i     (session_i),
      .flush_i       (flush_i),
      .phy_data_i    (phy_rx_data_i),
      .phy_ctrl_i    (phy_rx_ctrl_i),
      .phy_err_i     (phy_rx_err_i),
      .phy_valid_i   (phy_rx_valid_i),
      .commit_valid_i(commit_valid_i),
      .commit_bytes_i(commit_bytes_i),
      .commit_first_i(commit_first_i),
      .commit_last_i (commit_last_i),
      .expected_seq_i(expected_seq_i),
      .free_valid_i  (receive_free_valid_i),
      .free_charge_i (receive_free_charge_i)
  );

  // CREDIT
  mo_link_fv_credit_check #(
      .Cfg(Cfg)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state_i),
      .session_i    (session_i),
      .session_afc_i(session_afc_i),
      .rx_ctrl_i    (rx_ctrl_i),
      .phy_data_i   (phy_tx_data_i),
      .phy_ctrl_i   (phy_tx_ctrl_i),
      .phy_valid_i  (phy_tx_valid_i),
      .phy_ready_i  (phy_tx_ready_i)
  );

  // REPLAY BUFFER
  mo_link_fv_replay_check #(
      .Cfg       (Cfg),
      .NumWatched(Cfg.BufWords)
  ) u_replay (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .session_i    (session_i),
      .flush_i      (flush_i),
      .session_afc_i(session_afc_i),
      .watch_i      (every_word),
      .wr_i         (replay_wr_i),
      .wr_addr_i    (replay_wr_addr_i),
      .push_valid_i (push_valid_i),
      .push_ready_i (push_ready_i),
      .push_addr_i  (push_addr_i),
      .push_bytes_i (push_bytes_i),
      .rewind_i     (rewind_i),
      .rewind_addr_i(rewind_addr_i),
      .rewind_words_i(rewind_words_i),
      .free_valid_i (replay_free_valid_i),
      .free_words_i (replay_free_words_i),
      .rd_i         (replay_rd_i),
      .rd_addr_i    (replay_rd_addr_i),
      .rx_ctrl_i    (rx_ctrl_i),
      .phy_data_i   (phy_tx_data_i),
      .phy_ctrl_i   (phy_tx_ctrl_i),
      .phy_valid_i  (phy_tx_valid_i),
      .phy_ready_i  (phy_tx_ready_i)
  );

endmodule

bind mo_link mo_link_fv_props #(
    .Cfg(Cfg)
) u_fv_props (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .state_i              (state),
    .session_i            (session_start),
    .flush_i              (link_down),
    .session_afc_i        (session_afc),
    .rx_ctrl_i            (rx_ctrl),
    .phy_rx_data_i        (phy_rx_data_i),
    .phy_rx_ctrl_i        (phy_rx_ctrl_i),
    .phy_rx_err_i         (phy_rx_err_i),
    .phy_rx_valid_i       (phy_rx_valid_i),
    .commit_valid_i       (commit_valid),
    .commit_bytes_i       (commit_bytes),
    .commit_first_i       (commit_first),
    .commit_last_i        (commit_last),
    .expected_seq_i       (expected_seq),
    .receive_free_valid_i (receive_free_valid),
    .receive_free_charge_i(receive_free_charge),
    .phy_tx_data_i        (phy_tx_data_o),
    .phy_tx_ctrl_i        (phy_tx_ctrl_o),
    .phy_tx_valid_i       (phy_tx_valid_o),
    .phy_tx_ready_i       (phy_tx_ready_i),
    .replay_wr_i          (replay_wr),
    .replay_wr_addr_i     (replay_wr_addr),
    .push_valid_i         (push_valid),
    .push_ready_i         (push_ready),
    .push_addr_i          (push_addr),
    .push_bytes_i         (push_bytes),
    .rewind_i             (u_framer.rewind),
    .rewind_addr_i        (u_framer.frame_addr_q),
    .rewind_words_i       (u_framer.frame_words_q),
    .replay_free_valid_i  (replay_free_valid),
    .replay_free_words_i  (replay_free_words),
    .replay_rd_i          (replay_rd),
    .replay_rd_addr_i     (replay_rd_addr)
);
