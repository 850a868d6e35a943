// Proof harness for the sender's credit against free pushes, control words and PHY.
module mo_link_fv_credit
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkSmallCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e next_state_i,
    input logic        heard_i,
    input link_cfg_t   cfg_i,

    input logic                              push_valid_i,
    input logic   [$clog2(Cfg.BufWords)-1:0] push_addr_i,
    input bytes_t                            push_bytes_i,
    input logic                              push_first_i,
    input logic                              push_last_i,

    input logic      [WordWidth-1:0] buf_rd_data_i,
    input rx_ctrl_t                  rx_ctrl_i,
    input ctrl_req_t                 ctrl_req_i,
    input logic                      phy_ready_i
);

  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);

  link_state_e                     state;
  logic                            session_start;
  logic                            link_down;
  logic                            session_afc;
  logic                            busy;
  logic                            push_ready;

  // verilator lint_off UNUSEDSIGNAL
  logic                            free_valid;
  frame_words_t                    free_words;
  logic                            buf_rd;
  logic         [BufAddrWidth-1:0] buf_rd_addr;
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
  link_events_t                    events;
  // verilator lint_on UNUSEDSIGNAL
  logic         [   WordWidth-1:0] phy_data;
  logic                            phy_ctrl;
  logic                            phy_valid;

  // RESET AND SETTINGS
  logic                            started_q = 1'b0;
  link_cfg_t                       cfg_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (cfg_i == cfg_q);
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

  // FRAMER SIDE
  // A descriptor waits until taken, unless the link goes down, and comes only
  // while the link is up.
  logic push_wait_q;
  bytes_t push_bytes_q;
  logic push_first_q;
  logic push_last_q;
  logic [BufAddrWidth-1:0] push_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_wait_q <= 1'b0;
    end else begin
      push_wait_q <= push_valid_i && !push_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    push_addr_q  <= push_addr_i;
    push_bytes_q <= push_bytes_i;
    push_first_q <= push_first_i;
    push_last_q  <= push_last_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (push_valid_i) begin
        assume (state == LinkUp && push_bytes_i != '0 && push_bytes_i <= cfg_i.max_payload);
      end
      if (push_wait_q && state == LinkUp) begin
        assume (push_valid_i && push_addr_i == push_addr_q && push_bytes_i == push_bytes_q
                && push_first_i == push_first_q && push_last_i == push_last_q);
      end
    end
  end

  // CONTROL SIDE
  // The receiver passes one good control word at a time and none while down.
  // INIT is asked for only in Init and NAC only in Up.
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

  // UNIT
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
      .push_valid_i         (push_valid_i),
      .push_ready_o         (push_ready),
      .push_addr_i          (push_addr_i),
      .push_bytes_i         (push_bytes_i),
      .push_first_i         (push_first_i),
      .push_last_i          (push_last_i),
      .free_valid_o         (free_valid),
      .free_words_o         (free_words),
      .buf_rd_o             (buf_rd),
      .buf_rd_addr_o        (buf_rd_addr),
      .buf_rd_data_i        (buf_rd_data_i),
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
      .events_o             (events)
  );

  // PROPERTIES
  mo_link_fv_credit_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state),
      .session_i    (session_start),
      .session_afc_i(session_afc),
      .rx_ctrl_i    (rx_ctrl_i),
      .phy_data_i   (phy_data),
      .phy_ctrl_i   (phy_ctrl),
      .phy_valid_i  (phy_valid),
      .phy_ready_i  (phy_ready_i)
  );

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_new_frame : cover (u_check.new_frame);
      cover_credit_used : cover (u_check.new_frame && u_check.charge == u_check.slack);
      cover_second_frame : cover (u_check.new_frame && u_check.next_q == seq_t'(1));
      cover_replay : cover (u_check.offer && !u_check.new_frame);
    end
  end

endmodule
