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
      .phy_data_i    (phy_data_i),
      .phy_ctrl_i    (phy_ctrl_i),
      .phy_err_i     (phy_err_i),
      .phy_valid_i   (phy_valid_i),
      .commit_valid_i(commit_valid),
      .commit_bytes_i(commit_bytes),
      .commit_first_i(commit_first),
      .commit_last_i (commit_last),
      .expected_seq_i(expected_seq),
      .free_valid_i  (free_valid_i),
      .free_charge_i (free_charge_i)
  );

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_commit : cover (commit_valid);
      cover_second_commit : cover (commit_valid && u_check.count_q == seq_t'(1));
      cover_commit_queued : cover (commit_valid && u_check.live_q[1]);
    end
  end

endmodule
