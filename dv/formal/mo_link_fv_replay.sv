// Proof harness for replay buffer ownership across the framer and the sender.
module mo_link_fv_replay
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkSmallCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched buffer word, held for the whole trace
    input logic [$clog2(Cfg.BufWords)-1:0] watch_i,

    input link_state_e next_state_i,
    input logic        heard_i,
    input link_cfg_t   cfg_i,

    input logic [KeepWidth-1:0] up_keep_i,
    input logic                 up_last_i,
    input logic                 up_valid_i,

    input rx_ctrl_t  rx_ctrl_i,
    input ctrl_req_t ctrl_req_i,
    input logic      phy_ready_i
);

  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);

  link_state_e                     state;
  logic                            session_start;
  logic                            link_down;
  logic                            session_afc;
  logic                            busy;
  logic                            up_ready;
  logic                            buf_wr;
  logic         [BufAddrWidth-1:0] buf_wr_addr;
  logic                            push_valid;
  logic                            push_ready;
  logic         [BufAddrWidth-1:0] push_addr;
  bytes_t                          push_bytes;
  logic                            push_first;
  logic                            push_last;
  logic                            free_valid;
  frame_words_t                    free_words;
  logic                            buf_rd;
  logic         [BufAddrWidth-1:0] buf_rd_addr;

  // verilator lint_off UNUSEDSIGNAL
  logic         [   WordWidth-1:0] buf_wr_data;
  link_events_t                    framer_events;
  logic                            init_sent;
  logic                            nac_sent;
  logic                            afc_sent;
  logic                            protocol_error;
  logic                            replay_limit;
  logic         [             7:0] unacked;
  logic         [             7:0] table_count;
  logic         [             3:0] replays_no_progress;
  credit_t                         credit_left;
  seq_t                            next_seq;
  seq_t                            oldest_seq;
  link_events_t                    sender_events;
  logic         [   WordWidth-1:0] phy_data;
  logic                            phy_ctrl;
  logic                            phy_valid;
  // verilator lint_on UNUSEDSIGNAL

  // RESET, SETTINGS AND WATCHED WORD
  logic                            started_q = 1'b0;
  link_cfg_t                       cfg_q;
  logic         [BufAddrWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
    watch_q   <= watch_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (cfg_i == cfg_q && watch_i == watch_q);
    end
    assume (cfg_i.max_payload >= bytes_t'(8) && cfg_i.max_payload <= bytes_t'(256)
            && cfg_i.max_payload[2:0] == '0);
    assume (cfg_i.afc_frames >= 5'd1 && cfg_i.afc_frames <= 5'd16);
    assume (cfg_i.afc_timer != '0 && cfg_i.afc_refresh != '0 && cfg_i.nac_timer != '0
            && cfg_i.replay_timer != '0 && cfg_i.init_timer != '0 && cfg_i.replay_limit != '0);
  end

  // LINK STATE
  mo_link_fv_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .next_i       (next_state_i),
      .heard_i      (heard_i),
      .busy_i       (busy),
      .state_o      (state),
      .session_o    (session_start),
      .down_o       (link_down),
      .session_afc_o(session_afc)
  );

  // UPPER STREAM
  logic                 up_wait_q;
  logic [KeepWidth-1:0] up_keep_q;
  logic                 up_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_wait_q <= 1'b0;
    end else begin
      up_wait_q <= up_valid_i && !up_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    up_keep_q <= up_keep_i;
    up_last_q <= up_last_i;
  end

  always_comb begin
    if (rst_ni && up_wait_q) begin
      assume (up_valid_i && up_keep_i == up_keep_q && up_last_i == up_last_q);
    end
  end

  // CONTROL SIDE
  always_comb begin
    if (rst_ni) begin
      assume (32'(rx_ctrl_i.afc) + 32'(rx_ctrl_i.nac) + 32'(rx_ctrl_i.init) <= 1);
      if (state == LinkDown) begin
        assume (!rx_ctrl_i.afc && !rx_ctrl_i.nac && !rx_ctrl_i.init);
      end
      if (ctrl_req_i.init) begin
        assume (state == LinkInit);
      end
      if (ctrl_req_i.nac) begin
        assume (state == LinkUp);
      end
    end
  end

  // UNITS
  mo_link_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .max_payload_i(cfg_i.max_payload),
      .link_up_i    (state == LinkUp),
      .flush_i      (link_down),
      .run_i        (1'b1),
      .up_data_i    ('0),
      .up_keep_i    (up_keep_i),
      .up_last_i    (up_last_i),
      .up_valid_i   (up_valid_i),
      .up_ready_o   (up_ready),
      .buf_wr_o     (buf_wr),
      .buf_wr_addr_o(buf_wr_addr),
      .buf_wr_data_o(buf_wr_data),
      .push_valid_o (push_valid),
      .push_ready_i (push_ready),
      .push_addr_o  (push_addr),
      .push_bytes_o (push_bytes),
      .push_first_o (push_first),
      .push_last_o  (push_last),
      .free_valid_i (free_valid),
      .free_words_i (free_words),
      .events_o     (framer_events)
  );

  mo_link_sender #(
      .Cfg(Cfg)
  ) u_sender (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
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
      .free_valid_o         (free_valid),
      .free_words_o         (free_words),
      .buf_rd_o             (buf_rd),
      .buf_rd_addr_o        (buf_rd_addr),
      .buf_rd_data_i        ('0),
      .rx_ctrl_i            (rx_ctrl_i),
      .ctrl_req_i           (ctrl_req_i),
      .init_sent_o          (init_sent),
      .nac_sent_o           (nac_sent),
      .afc_sent_o           (afc_sent),
      .phy_data_o           (phy_data),
      .phy_ctrl_o           (phy_ctrl),
      .phy_valid_o          (phy_valid),
      .phy_ready_i          (phy_ready_i),
      .busy_o               (busy),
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

  // CHOSEN FRAMES
  // The checker sees start words as the sender chooses them, not at the port.
  // The output queue between the two only delays words in order, and watching
  // at the port would need invariants of the queue contents as well.
  logic                 chosen;
  logic [WordWidth-1:0] chosen_word;

  assign chosen      = u_sender.take_frame;
  assign chosen_word = u_sender.frame_start;

  // PROPERTIES
  mo_link_fv_replay_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .session_i    (session_start),
      .flush_i      (link_down),
      .session_afc_i(session_afc),
      .watch_i      (watch_i),
      .wr_i         (buf_wr),
      .wr_addr_i    (buf_wr_addr),
      .push_valid_i (push_valid),
      .push_ready_i (push_ready),
      .push_addr_i  (push_addr),
      .push_bytes_i (push_bytes),
      .rewind_i     (u_framer.rewind),
      .rewind_addr_i(u_framer.frame_addr_q),
      .rewind_words_i(u_framer.frame_words_q),
      .free_valid_i (free_valid),
      .free_words_i (free_words),
      .rd_i         (buf_rd),
      .rd_addr_i    (buf_rd_addr),
      .rx_ctrl_i    (rx_ctrl_i),
      .phy_data_i   (chosen_word),
      .phy_ctrl_i   (1'b1),
      .phy_valid_i  (chosen),
      .phy_ready_i  (1'b1)
  );

  // COVERS
  logic freed_q;  // the watched word was freed by an acknowledgment

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= 1'b0;
    end else if (u_check.gen_word[0].freed) begin
      freed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_held : cover (u_check.gen_word[0].held);
      cover_freed : cover (u_check.gen_word[0].freed);
      cover_rewritten : cover (u_check.gen_word[0].written && freed_q);
      cover_released_read :
      cover (buf_rd && buf_rd_addr == watch_i && u_check.gen_word[0].released);
    end
  end

endmodule
