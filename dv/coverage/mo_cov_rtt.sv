module mo_cov_rtt #(
    parameter mo_pkg::mo_cfg_t Cfg = mo_pkg::MoDefaultCfg
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           grant_valid_i,
    input logic                           grant_ready_i,
    input mo_pkg::grant_t                 grant_i,
    input logic                           grant_done_valid_i,
    input mo_pkg::tag_t                   grant_done_tag_i,
    input logic                           grant_lost_valid_i,
    input logic           [Cfg.NumTags-1:0] answered_i,
    input logic           [Cfg.NumTags-1:0] aborting_i,
    input logic                           dout_rd_valid_i,
    input logic                           dout_rd_ready_i,
    input mo_pkg::dout_rd_req_t           dout_rd_i,
    input logic                           dout_data_valid_i,
    input mo_pkg::dout_rd_data_t          dout_data_i,
    input logic                           dout_seg_valid_i,
    input logic                           dout_seg_ready_i,
    input mo_pkg::dout_seg_t              dout_seg_i,
    input logic                           dout_beat_valid_i,
    input logic                           dout_beat_ready_i
);
  localparam int unsigned BeatBytes = 8;
  localparam int unsigned ReadBytes = 256;

  logic grant_fire;
  logic done_fire;
  logic [2:0] held_q[Cfg.NumTags];
  logic [7:0] total_q;
  longint unsigned requested_q;
  longint unsigned sent_q;
  logic discarded_q;

  assign grant_fire = grant_valid_i && grant_ready_i;
  assign done_fire = grant_done_valid_i;

  // GRANTS HELD
  // Every grant taken from the receive parser gives exactly one grant_done,
  // sent or discarded, so the count per tag is exact.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < int'(Cfg.NumTags); t++) held_q[t] <= '0;
      total_q <= '0;
    end else begin
      for (int t = 0; t < int'(Cfg.NumTags); t++)
        held_q[t] <= held_q[t] + 3'(grant_fire && grant_i.tag == mo_pkg::tag_t'(t))
                     - 3'(done_fire && grant_done_tag_i == mo_pkg::tag_t'(t));
      total_q <= total_q + 8'(grant_fire) - 8'(done_fire);
    end
  end

  // DATA OUT BUFFER
  // Bytes requested from memory and not yet passed to the transmit builder
  // are a lower bound of the buffer in use, because each beat out counts as
  // eight bytes. Discarded data leaves without beats, so the bound is only
  // trusted until the first discard after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= 0;
      sent_q      <= 0;
      discarded_q <= 1'b0;
    end else begin
      if (dout_rd_valid_i && dout_rd_ready_i) requested_q <= requested_q + longint'(dout_rd_i.length);
      if (dout_beat_valid_i && dout_beat_ready_i) sent_q <= sent_q + BeatBytes;
      if (grant_lost_valid_i || (dout_data_valid_i && dout_data_i.err)
          || (dout_seg_valid_i && dout_seg_ready_i && dout_seg_i.discard)
          || (done_fire && (answered_i[grant_done_tag_i] || aborting_i[grant_done_tag_i])))
        discarded_q <= 1'b1;
    end
  end

  // COVER POINTS
  rtt_tag_grants_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    grant_fire && held_q[grant_i.tag] == 3'(Cfg.GrantsPerTag - 1));
  rtt_grant_table_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    total_q >= 8'(Cfg.NumGrants) && grant_valid_i && !grant_ready_i);
  rtt_dout_buffer_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !discarded_q && requested_q >= sent_q + longint'(Cfg.DoutBufBytes - ReadBytes + 1));
endmodule

bind mo_rtt mo_cov_rtt #(
    .Cfg(Cfg)
) u_cov_rtt (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .grant_valid_i     (grant_valid_i),
    .grant_ready_i     (grant_ready_o),
    .grant_i           (grant_i),
    .grant_done_valid_i(grant_done_valid_o),
    .grant_done_tag_i  (grant_done_tag_o),
    .grant_lost_valid_i(grant_lost_valid_o),
    .answered_i        (answered_i),
    .aborting_i        (aborting_i),
    .dout_rd_valid_i   (dout_rd_valid_o),
    .dout_rd_ready_i   (dout_rd_ready_i),
    .dout_rd_i         (dout_rd_o),
    .dout_data_valid_i (dout_data_valid_i),
    .dout_data_i       (dout_data_i),
    .dout_seg_valid_i  (dout_seg_valid_o),
    .dout_seg_ready_i  (dout_seg_ready_i),
    .dout_seg_i        (dout_seg_o),
    .dout_beat_valid_i (dout_beat_valid_o),
    .dout_beat_ready_i (dout_beat_ready_i)
);
