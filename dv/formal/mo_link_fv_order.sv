// Proof harness for the receiver's commit order against a free PHY receive port.
module mo_link_fv_order
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkSmallCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e next_state_i,
    input logic        heard_i,

    input logic [WordWidth-1:0] phy_data_i,
    input logic                 phy_ctrl_i,
    input logic                 phy_err_i,
    input logic                 phy_valid_i,

    input logic    free_valid_i,
    input credit_t free_charge_i
);

  localparam int unsigned BufAddrWidth = $clog2(Cfg.BufWords);
  localparam int unsigned TailWidth = $clog2(Cfg.RxFrames + 1);

  link_state_e                     state;
  logic                            session_start;
  logic                            link_down;
  logic                            session_afc;

  // verilator lint_off UNUSEDSIGNAL
  logic                            buf_wr;
  logic         [BufAddrWidth-1:0] buf_wr_addr;
  logic         [   WordWidth-1:0] buf_wr_data;
  logic         [   TailWidth-1:0] tail_frames;
  rx_ctrl_t                        rx_ctrl;
  logic                            frame_bad;
  logic                            duplicate;
  link_events_t                    events;
  // verilator lint_on UNUSEDSIGNAL
  logic                            commit_valid;
  bytes_t                          commit_bytes;
  logic                            commit_first;
  logic                            commit_last;
  seq_t                            expected_seq;

  // RESET
  logic                            started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // PAYLOAD
  // Payload words reach the commit only through the CRC-32, which the end word
  // can still make good or bad, so they are held at zero.
  always_comb begin
    if (phy_valid_i && !phy_ctrl_i) begin
      assume (phy_data_i == '0);
    end
  end

  // LINK STATE
  mo_link_fv_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .next_i       (next_state_i),
      .heard_i      (heard_i),
      .busy_i       (1'b0),
      .state_o      (state),
      .session_o    (session_start),
      .down_o       (link_down),
      .session_afc_o(session_afc)
  );

  // UNIT
  mo_link_receiver #(
      .Cfg(Cfg)
  ) u_receiver (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state),
      .session_i     (session_start),
      .flush_i       (link_down),
      .phy_data_i    (phy_data_i),
      .phy_ctrl_i    (phy_ctrl_i),
      .phy_err_i     (phy_err_i),
      .phy_valid_i   (phy_valid_i),
      .buf_wr_o      (buf_wr),
      .buf_wr_addr_o (buf_wr_addr),
      .buf_wr_data_o (buf_wr_data),
      .commit_valid_o(commit_valid),
      .commit_bytes_o(commit_bytes),
      .commit_first_o(commit_first),
      .commit_last_o (commit_last),
      .tail_frames_o (tail_frames),
      .free_valid_i  (free_valid_i),
      .free_charge_i (free_charge_i),
      .rx_ctrl_o     (rx_ctrl),
      .frame_bad_o   (frame_bad),
      .duplicate_o   (duplicate),
      .expected_seq_o(expected_seq),
      .events_o      (events)
  );

  // WORDS SEEN
  // The checker sees each word where the receiver decodes it, two registers
  // after the port, so that its frame lines up with the receiver's own.
  logic                 seen_valid;
  logic                 seen_ctrl;
  logic                 seen_err;
  logic [WordWidth-1:0] seen_data;

  assign seen_ctrl  = u_receiver.dec_start_q || u_receiver.dec_end_q || u_receiver.dec_other_q;
  assign seen_valid = seen_ctrl || u_receiver.dec_payload_q;
  assign seen_err   = u_receiver.dec_err_q;
  assign seen_data  = u_receiver.dec_data_q;

  // PROPERTIES
  // The solver cannot show two CRC-32 networks equal in useful time, so the
  // proof leaves the CRC out of the good frame. Simulation checks it.
  mo_link_fv_order_check #(
      .Cfg     (Cfg),
      .CheckCrc(1'b0)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_i       (state),
      .session_i     (session_start),
      .flush_i       (link_down),
      .phy_data_i    (seen_data),
      .phy_ctrl_i    (seen_ctrl),
      .phy_err_i     (seen_err),
      .phy_valid_i   (seen_valid),
      .commit_valid_i(commit_valid),
      .commit_bytes_i(commit_bytes),
      .commit_first_i(commit_first),
      .commit_last_i (commit_last),
      .expected_seq_i(expected_seq),
      .free_valid_i  (free_valid_i),
      .free_charge_i (free_charge_i)
  );

  // INVARIANTS
  // These tie the checker's frame, queue and counts to the receiver's framing,
  // end check and result stages, so the induction starts only from states that
  // reset can reach. A frame's charge is reserved from its first written word
  // and held once committed, and the free space trails both by the one cycle
  // that the receiver sums its changes in.
  localparam int unsigned WordsCap = MaxFrameWords + 1;

  typedef struct packed {
    seq_t   seq;
    bytes_t bytes;
    logic   first;
    logic   last;
  } frame_t;

  frame_t  open_frame;
  frame_t  check_frame;
  frame_t  result_frame;
  credit_t reserved;
  logic    check_good;

  assign open_frame = '{
          seq: u_receiver.frame_seq_q,
          bytes: u_receiver.frame_bytes_q,
          first: u_receiver.frame_first_q,
          last: u_receiver.frame_last_q
      };
  assign check_frame = '{
          seq: u_receiver.chk_seq_q,
          bytes: u_receiver.chk_bytes_q,
          first: u_receiver.chk_first_q,
          last: u_receiver.chk_last_q
      };
  assign result_frame = '{
          seq: u_receiver.res_number_q,
          bytes: u_receiver.res_bytes_q,
          first: u_receiver.res_first_q,
          last: u_receiver.res_last_q
      };
  assign check_good = u_receiver.chk_valid_q && u_receiver.chk_end_q && !u_receiver.chk_stray_q
                   && !u_receiver.chk_cut_q && !u_receiver.chk_broken_q && u_receiver.chk_up_q
                   && !u_receiver.chk_sym_q && u_receiver.chk_len_ok_q;
  assign reserved = (u_receiver.frame_writing_q ? credit_t'(u_receiver.frame_charge_q) : '0)
                  + (u_receiver.chk_valid_q && u_receiver.chk_written_q
                     ? credit_t'(u_receiver.chk_charge_q) : '0)
                  + (u_receiver.res_commit_q ? credit_t'(u_receiver.res_charge_q) : '0);

  // Frames of a session that ended stay in the end check and result stages for
  // up to two cycles after the link down.
  logic [1:0] down_q;
  logic       recent_down;
  logic       up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= '0;
    end else begin
      down_q <= {down_q[0], link_down};
    end
  end

  assign recent_down = link_down || down_q != '0;
  assign up = state == LinkUp;

  always_comb begin
    if (rst_ni) begin
      frame_open : assert (u_check.in_frame_q == u_receiver.frame_q);
      if (u_receiver.frame_q && u_receiver.frame_up_q) begin
        frame_in_up : assert (up || link_down);
      end
      if (check_good) begin
        check_in_up : assert (up || recent_down);
      end
      if (u_receiver.res_commit_q) begin
        result_in_up : assert (up || recent_down);
      end
      if (u_receiver.frame_q) begin
        frame_fields :
        assert (u_check.frame_q == open_frame && u_check.bad_q == u_receiver.frame_sym_q
                && u_check.words_q == ((u_receiver.frame_count_q > frame_words_t'(WordsCap))
                                       ? (FrameWordsWidth + 1)'(WordsCap)
                                       : (FrameWordsWidth + 1)'(u_receiver.frame_count_q)));
        frame_sizes :
        assert (u_receiver.frame_bytes_q != '0 && u_receiver.frame_bytes_q <= bytes_t'(256)
                && u_receiver.frame_words_q == frame_words(
            u_receiver.frame_bytes_q
        ) && credit_t'(u_receiver.frame_charge_q) == frame_charge(
            u_receiver.frame_bytes_q
        ));
      end
      if (u_receiver.frame_writing_q) begin
        frame_writing :
        assert (u_receiver.frame_q && u_receiver.frame_up_q && u_receiver.frame_count_q != '0
                && (up || link_down));
      end
      expected_match :
      assert (u_receiver.expected_q == u_check.count_q
              && u_receiver.expected_plus_q == u_receiver.expected_q + 1'b1);

      // End check and result
      if (check_good && up) begin
        check_queued : assert (u_check.live_q[0] && u_check.entry_q[0] == check_frame);
      end
      if (u_receiver.chk_valid_q && u_receiver.chk_written_q) begin
        check_written :
        assert (u_receiver.chk_end_q && u_receiver.chk_up_q
                && credit_t'(u_receiver.chk_charge_q) == frame_charge(
            u_receiver.chk_bytes_q
        ));
      end
      if (check_good && up && !u_receiver.res_commit_q) begin
        check_diff : assert (u_receiver.chk_diff_q == u_receiver.expected_q - u_receiver.chk_seq_q);
      end
      if (u_receiver.res_commit_q && up) begin
        result_queued :
        assert (u_receiver.res_number_q == u_receiver.expected_q
                && ((u_check.live_q[0] && u_check.entry_q[0] == result_frame)
                    || (u_check.live_q[1] && u_check.entry_q[1] == result_frame))
                && credit_t'(u_receiver.res_charge_q) == frame_charge(
            u_receiver.res_bytes_q
        ) && !(u_receiver.chk_valid_q && u_receiver.chk_end_q));
      end

      // Free space
      free_space :
      assert (u_receiver.free_q + u_receiver.delta_q
              == credit_t'(Cfg.BufWords) - credit_t'(u_check.held_q) - reserved);
      free_range : assert (u_receiver.free_q <= credit_t'(Cfg.BufWords));
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_commit : cover (commit_valid);
      cover_second_commit : cover (commit_valid && u_check.count_q == seq_t'(1));
      cover_commit_queued : cover (commit_valid && u_check.live_q[1]);
    end
  end

endmodule
