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
  logic         [   WordWidth-1:0] phy_data;
  logic                            phy_ctrl;
  logic                            phy_valid;
  // verilator lint_on UNUSEDSIGNAL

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
      .events_o             (events)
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
  mo_link_fv_credit_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state),
      .session_i    (session_start),
      .session_afc_i(session_afc),
      .rx_ctrl_i    (rx_ctrl_i),
      .phy_data_i   (chosen_word),
      .phy_ctrl_i   (1'b1),
      .phy_valid_i  (chosen),
      .phy_ready_i  (1'b1)
  );

  // INVARIANTS
  // These tie the checker's counts and limit to the sender's own, so the
  // induction starts only from states that reset can reach. Between a link down
  // and the next session the sender has cleared its counts and the checker not.
  localparam credit_t HalfSpace = credit_t'(1 << (CreditWidth - 1));

  localparam int unsigned IdxWidth = $clog2(Cfg.TableDepth);

  logic live;

  assign live = state == LinkUp || (state == LinkInit && !session_start);

  always_comb begin
    if (rst_ni) begin
      if (live) begin
        counts_match :
        assert (u_check.next_q == u_sender.next_new_q && u_check.sent_q == u_sender.charged_q);
      end
      if (u_sender.afc_seen_q) begin
        limit_behind :
        assert (u_check.afc_seen_q && credit_t'(u_check.limit_q - u_sender.limit_q) < HalfSpace);
        sender_slack : assert (credit_t'(u_sender.limit_q - u_sender.charged_q) < HalfSpace);
      end
      if (!u_sender.afc_seen_q) begin
        sender_fresh : assert (u_sender.limit_q == '0 && u_sender.charged_q == '0);
      end
      // The credit left trails the limit and the charge by a cycle, and a frame
      // taken in that cycle keeps the sender inside its frame until it is exact.
      if (!u_sender.in_frame_q) begin
        credit_trails :
        assert (credit_t'(u_sender.limit_q - u_sender.charged_q - u_sender.credit_left_q)
                < HalfSpace);
      end
      if (u_check.afc_seen_q) begin
        check_slack : assert (credit_t'(u_check.limit_q - u_check.sent_q) < HalfSpace);
      end
      if (u_sender.rx_afc_q) begin
        pending_limit :
        assert (u_check.afc_seen_q && credit_t'(u_check.limit_q - u_sender.rx_limit_q) < HalfSpace
                && credit_t'(u_sender.rx_limit_q - u_sender.charged_q) < HalfSpace);
      end
      if (u_sender.replay_active_q) begin
        replay_not_new : assert (u_sender.replay_ptr_q != u_sender.next_new_q);
      end
      copies :
      assert (u_sender.next_new_less_q == u_sender.next_new_q - 1'b1
              && u_sender.ack_less_q == u_sender.ack_q - 1'b1
              && u_sender.rx_seq_next_q == u_sender.rx_seq_q + 1'b1);

      // Frame table
      table_range :
      assert (u_sender.count_q <= 8'(Cfg.TableDepth) && u_sender.unacked_q <= u_sender.count_q);
      table_count_match : assert (u_sender.count_q == 8'(u_sender.push_seq_q - u_sender.free_q));
      table_unacked_match : assert (u_sender.unacked_q == 8'(u_sender.next_new_q - u_sender.ack_q));
      table_sent_held : assert (8'(u_sender.next_new_q - u_sender.free_q) <= u_sender.count_q);
      table_acked_sent :
      assert (8'(u_sender.ack_q - u_sender.free_q) <= 8'(u_sender.next_new_q - u_sender.free_q));
      look_charge : assert (u_sender.look_charge_q == frame_charge(u_sender.look_q.bytes));
      look_words : assert (u_sender.look_words_q == frame_words(u_sender.look_q.bytes));
      if (u_sender.look_exists_q) begin
        look_bytes :
        assert (u_sender.look_q.bytes != '0 && u_sender.look_q.bytes <= cfg_i.max_payload);
      end
    end
  end

  // Entries from the oldest held frame up to the next push hold real frames.
  for (genvar i = 0; i < Cfg.TableDepth; i++) begin : gen_entry
    logic [IdxWidth-1:0] place;  // from the oldest frame held

    assign place = IdxWidth'(i) - u_sender.free_q[IdxWidth-1:0];

    always_comb begin
      if (rst_ni && 8'(place) < u_sender.count_q) begin
        entry_bytes :
        assert (u_sender.table_q[i].bytes != '0 && u_sender.table_q[i].bytes <= cfg_i.max_payload);
      end
    end
  end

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
