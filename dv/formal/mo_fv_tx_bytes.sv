// Proof harness for Data Out bytes on the link against the segments the transmit builder takes.
module mo_fv_tx_bytes
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag and byte offset, held for the whole trace
    input logic [$clog2(Cfg.NumTags)-1:0] watch_i,
    input len_t                           watch_offset_i,

    // Data Out segments and beats from the RTT engine
    input logic       dout_seg_valid_i,
    input dout_seg_t  dout_seg_i,
    input logic       dout_beat_valid_i,
    input dout_beat_t dout_beat_i,

    // Commands and their context
    input logic               cmd_go_valid_i,
    input tag_t               cmd_go_tag_i,
    input logic               ctx_rd_ready_i,
    input ctx_t               ctx_rsp_i,
    input logic [NumTags-1:0] aborting_i,

    input logic link_tx_ready_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned BeatCountWidth = 16;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // verilator lint_off UNUSEDSIGNAL
  logic                     cmd_go_ready;
  logic                     cmd_sent_valid;
  tag_t                     cmd_sent_tag;
  logic                     cmd_done_valid;
  tag_t                     cmd_done_tag;
  logic                     cmd_done_dropped;
  tag_t                     ctx_rd_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic                     dout_seg_ready;
  logic                     dout_beat_ready;
  logic                     ctx_rd_valid;
  logic                     ctx_rsp_valid;
  logic [LinkDataWidth-1:0] link_data;
  logic [LinkKeepWidth-1:0] link_keep;
  logic                     link_last;
  logic                     link_valid;

  // UNIT
  mo_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_go_valid_i    (cmd_go_valid_i),
      .cmd_go_ready_o    (cmd_go_ready),
      .cmd_go_tag_i      (cmd_go_tag_i),
      .ctx_rd_valid_o    (ctx_rd_valid),
      .ctx_rd_ready_i    (ctx_rd_ready_i),
      .ctx_rd_tag_o      (ctx_rd_tag),
      .ctx_rsp_valid_i   (ctx_rsp_valid),
      .ctx_rsp_i         (ctx_rsp_i),
      .dout_seg_valid_i  (dout_seg_valid_i),
      .dout_seg_ready_o  (dout_seg_ready),
      .dout_seg_i        (dout_seg_i),
      .dout_beat_valid_i (dout_beat_valid_i),
      .dout_beat_ready_o (dout_beat_ready),
      .dout_beat_i       (dout_beat_i),
      .aborting_i        (aborting_i),
      .cmd_sent_valid_o  (cmd_sent_valid),
      .cmd_sent_tag_o    (cmd_sent_tag),
      .cmd_done_valid_o  (cmd_done_valid),
      .cmd_done_tag_o    (cmd_done_tag),
      .cmd_done_dropped_o(cmd_done_dropped),
      .link_tx_data_o    (link_data),
      .link_tx_keep_o    (link_keep),
      .link_tx_last_o    (link_last),
      .link_tx_valid_o   (link_valid),
      .link_tx_ready_i   (link_tx_ready_i)
  );

  // RESET AND WATCHED BYTE
  logic     started_q = 1'b0;
  tag_idx_t watch_q;
  len_t     watch_offset_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_q        <= watch_i;
    watch_offset_q <= watch_offset_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q && watch_offset_i == watch_offset_q);
    end
  end

  // CONTEXT SRAM
  // Responses follow a read two cycles later, as in the tag allocator.
  logic [1:0] ctx_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_pipe_q <= '0;
    end else begin
      ctx_pipe_q <= {ctx_pipe_q[0], ctx_rd_valid && ctx_rd_ready_i};
    end
  end

  assign ctx_rsp_valid = ctx_pipe_q[1];

  // SEGMENT CHANNEL
  // The RTT engine holds a segment and a beat until taken, and gives each taken
  // segment exactly ceil(length / 8) beats with last on the final one, as mo_tx
  // checks in simulation with dout_last_count_a.
  logic             seg_wait_q;
  logic             beat_wait_q;
  dout_seg_t        seg_held_q;
  dout_beat_t       beat_held_q;
  len_t             beats_left_q;
  logic             seg_fire;
  logic             beat_fire;
  logic             watch_seg;
  logic       [1:0] seg_count_q;  // segments taken that hold the watched byte

  assign seg_fire = dout_seg_valid_i && dout_seg_ready;
  assign beat_fire = dout_beat_valid_i && dout_beat_ready;
  assign watch_seg = seg_fire && dout_seg_i.tag == tag_t'(watch_q)
                  && dout_seg_i.offset <= watch_offset_q
                  && {1'b0, watch_offset_q} < {1'b0, dout_seg_i.offset} + {1'b0, dout_seg_i.length};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_wait_q   <= 1'b0;
      beat_wait_q  <= 1'b0;
      beats_left_q <= '0;
      seg_count_q  <= '0;
    end else begin
      seg_wait_q  <= dout_seg_valid_i && !dout_seg_ready;
      beat_wait_q <= dout_beat_valid_i && !dout_beat_ready;
      if (seg_fire) begin
        beats_left_q <= (dout_seg_i.length + len_t'(7)) >> 3;
      end else if (beat_fire) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (watch_seg && seg_count_q != 2'd3) begin
        seg_count_q <= seg_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    seg_held_q  <= dout_seg_i;
    beat_held_q <= dout_beat_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (seg_wait_q) begin
        assume (dout_seg_valid_i && dout_seg_i == seg_held_q);
      end
      if (beat_wait_q) begin
        assume (dout_beat_valid_i && dout_beat_i == beat_held_q);
      end
      if (dout_seg_valid_i) begin
        assume (dout_seg_i.length != '0 && dout_seg_i.length <= len_t'(65536)
                && {1'b0, dout_seg_i.offset} + {1'b0, dout_seg_i.length} <= {1'b0, MaxTransferBytes});
      end
      if (dout_beat_valid_i && beats_left_q != '0) begin
        assume (dout_beat_i.last == (beats_left_q == len_t'(1)));
      end
    end
  end

  // LINK MONITOR
  // Each packet's header gives type, tag, length and offset, and data beat k lane j
  // then carries byte offset + 8k + j when its keep bit is set.
  logic                      link_fire;
  logic [BeatCountWidth-1:0] beat_q;
  logic [               5:0] type_q;
  tag_t                      tag_q;
  len_t                      seg_len_q;
  len_t                      seg_off_q;
  logic                      watch_packet;
  len_t                      rel;
  logic [BeatCountWidth-1:0] data_beat;
  logic                      watch_beat;
  logic                      watch_sent;
  len_t                      seg_beats;
  logic [               1:0] sent_count_q;

  assign link_fire = link_valid && link_tx_ready_i;
  assign watch_packet = (type_q == UpiuDataOut) && tag_q == tag_t'(watch_q);
  assign rel = watch_offset_q - seg_off_q;
  assign data_beat = beat_q - BeatCountWidth'(HeaderBeats);
  assign watch_beat   = link_fire && watch_packet && beat_q >= BeatCountWidth'(HeaderBeats)
                      && rel[LenWidth-1:3] == len_t'(data_beat);
  assign watch_sent = watch_beat && link_keep[rel[2:0]];
  assign seg_beats = (seg_len_q + len_t'(7)) >> 3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (link_fire) begin
      beat_q <= link_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_fire && beat_q == 16'd0) begin
      type_q <= link_data[5:0];
      tag_q  <= link_data[31:24];
    end
    if (link_fire && beat_q == 16'd1) begin
      seg_len_q <= link_data[31:0];
    end
    if (link_fire && beat_q == 16'd2) begin
      seg_off_q <= link_data[31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_count_q <= '0;
    end else if (watch_sent && sent_count_q != 2'd3) begin
      sent_count_q <= sent_count_q + 1'b1;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // The watched byte leaves once for every segment taken that holds it
      if (watch_sent) begin
        byte_per_segment : assert (sent_count_q < seg_count_q);
      end
      if (beat_fire) begin
        beat_after_segment : assert (beats_left_q != '0);
      end
      // A Data Out packet carries exactly its declared length
      if (link_fire && beat_q >= 16'(HeaderBeats) && type_q == UpiuDataOut) begin
        dout_length :
        assert (
            32'(data_beat) < seg_beats
            && link_last == (32'(data_beat) + 1 == seg_beats)
            && link_keep == (link_last && seg_len_q[2:0] != '0 ? ~(8'hff << seg_len_q[2:0]) : 8'hff));
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_sent : cover (watch_sent);
      cover_sent_later : cover (watch_sent && data_beat != '0 && seg_off_q != '0);
    end
  end

endmodule
