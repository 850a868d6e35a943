// Proof harness for the segments that the RTT engine cuts from its grants.
module mo_fv_seg_fetch
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoSmallCfg,
    parameter int unsigned DmaReads = 2,  // reads the DMA model holds at once
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag and byte offset, held for the whole trace
    input logic [$clog2(Cfg.NumTags)-1:0] watch_i,
    input len_t                           watch_offset_i,

    input glb_cfg_t glb_cfg_i,

    // Grants from the receive parser
    input logic   grant_valid_i,
    input grant_t grant_i,

    // Local grants of Query writes from the transmit builder
    input logic   qry_grant_valid_i,
    input grant_t qry_grant_i,

    // Tag state
    input logic [NumTags-1:0] answered_i,
    input logic [NumTags-1:0] aborting_i,

    // DMA read side
    input logic                    dout_rd_ready_i,
    input logic                    dout_data_valid_i,
    input logic [AxiDataWidth-1:0] dout_data_i,
    input logic                    dout_data_err_i,

    // Transmit builder side
    input logic dout_seg_ready_i,
    input logic dout_beat_ready_i
);

  localparam int unsigned TagIdxWidth = $clog2(NumTags);
  localparam int unsigned ReadCountWidth = $clog2(DmaReads + 1);
  localparam int unsigned BeatCountWidth = 16;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;

  // verilator lint_off UNUSEDSIGNAL
  logic          grant_ready;
  logic          qry_grant_ready;
  logic          grant_done_valid;
  tag_t          grant_done_tag;
  logic          tag_err_valid;
  tag_err_t      tag_err;
  logic          err_valid;
  err_ev_t       err;
  // verilator lint_on UNUSEDSIGNAL
  logic          dout_rd_valid;
  dout_rd_req_t  dout_rd;
  logic          dout_data_valid;
  dout_rd_data_t dout_data;
  // verilator lint_off UNUSEDSIGNAL
  logic          dout_seg_valid;
  dout_seg_t     dout_seg;
  logic          dout_beat_valid;
  dout_beat_t    dout_beat;
  // verilator lint_on UNUSEDSIGNAL

  // UNIT
  mo_rtt #(
      .Cfg(Cfg)
  ) u_rtt (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .glb_cfg_i         (glb_cfg_i),
      .grant_valid_i     (grant_valid_i),
      .grant_ready_o     (grant_ready),
      .grant_i           (grant_i),
      .grant_done_valid_o(grant_done_valid),
      .grant_done_tag_o  (grant_done_tag),
      .grant_lost_valid_o(),
      .grant_lost_tag_o  (),
      .qry_grant_valid_i (qry_grant_valid_i),
      .qry_grant_ready_o (qry_grant_ready),
      .qry_grant_i       (qry_grant_i),
      .answered_i        (answered_i),
      .aborting_i        (aborting_i),
      .dout_rd_valid_o   (dout_rd_valid),
      .dout_rd_ready_i   (dout_rd_ready_i),
      .dout_rd_o         (dout_rd),
      .dout_data_valid_i (dout_data_valid),
      .dout_data_i       (dout_data),
      .dout_seg_valid_o  (dout_seg_valid),
      .dout_seg_ready_i  (dout_seg_ready_i),
      .dout_seg_o        (dout_seg),
      .dout_beat_valid_o (dout_beat_valid),
      .dout_beat_ready_i (dout_beat_ready_i),
      .dout_beat_o       (dout_beat),
      .tag_err_valid_o   (tag_err_valid),
      .tag_err_o         (tag_err),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  // RESET, WATCHED BYTE AND CONFIGURATION
  logic     started_q = 1'b0;
  tag_idx_t watch_q;
  len_t     watch_offset_q;
  glb_cfg_t glb_cfg_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_q        <= watch_i;
    watch_offset_q <= watch_offset_i;
    glb_cfg_q      <= glb_cfg_i;
  end

  // The segment size is configuration and changes only while the engine is idle.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q && watch_offset_i == watch_offset_q);
      assume (glb_cfg_i == glb_cfg_q);
    end
  end

  // GRANT CHANNELS
  // The receive parser holds a grant until it is taken and gives each tag
  // contiguous grants from offset 0, each at least one byte and inside the
  // largest transfer. A local grant follows the same rules and is at most the
  // largest Data Out segment, as the descriptor check allows.
  logic   grant_wait_q;
  grant_t grant_held_q;
  logic   qry_wait_q;
  grant_t qry_held_q;
  len_t   watch_next_q;
  logic   grant_fire;
  logic   qry_fire;
  grant_t fired;
  logic   watch_grant;

  assign grant_fire  = grant_valid_i && grant_ready;
  assign qry_fire    = qry_grant_valid_i && qry_grant_ready;
  assign fired       = qry_fire ? qry_grant_i : grant_i;
  assign watch_grant = (grant_fire || qry_fire) && fired.tag == tag_t'(watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_wait_q <= 1'b0;
      qry_wait_q   <= 1'b0;
      watch_next_q <= '0;
    end else begin
      grant_wait_q <= grant_valid_i && !grant_ready;
      qry_wait_q   <= qry_grant_valid_i && !qry_grant_ready;
      if (watch_grant) begin
        watch_next_q <= fired.offset + fired.count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    grant_held_q <= grant_i;
    qry_held_q   <= qry_grant_i;
  end

  always_comb begin
    if (rst_ni) begin
      if (grant_wait_q) begin
        assume (grant_valid_i && grant_i == grant_held_q);
      end
      if (qry_wait_q) begin
        assume (qry_grant_valid_i && qry_grant_i == qry_held_q);
      end
      if (grant_valid_i) begin
        assume (32'(grant_i.tag) < NumTags && grant_i.count != '0);
        assume ({1'b0, grant_i.offset} + {1'b0, grant_i.count} <= {1'b0, MaxTransferBytes});
      end
      if (qry_grant_valid_i) begin
        assume (32'(qry_grant_i.tag) < NumTags && qry_grant_i.count != '0);
        assume (qry_grant_i.count <= len_t'(mo_rtt_pkg::QuerySegBytes));
        assume ({1'b0, qry_grant_i.offset} + {1'b0, qry_grant_i.count}
                <= {1'b0, MaxTransferBytes});
      end
      if (grant_valid_i && grant_i.tag == tag_t'(watch_q)) begin
        assume (grant_i.offset == watch_next_q);
      end
      if (qry_grant_valid_i && qry_grant_i.tag == tag_t'(watch_q)) begin
        assume (qry_grant_i.offset == watch_next_q);
      end
      // Both channels name the watched tag only one at a time.
      assume (!(grant_valid_i && qry_grant_valid_i && grant_i.tag == tag_t'(watch_q)
                && qry_grant_i.tag == tag_t'(watch_q)));
    end
  end

  // DMA READ MODEL
  // Reads return in order as packed 16-byte beats, the last one shorter, at any pace.
  logic [ReadCountWidth-1:0] reads_q;
  len_t                      read_len_q  [DmaReads];
  logic [BeatCountWidth-1:0] beat_done_q;
  len_t                      head_len;
  len_t                      head_left;
  logic                      head_last;
  logic                      read_fire;

  assign read_fire = dout_rd_valid && dout_rd_ready_i;
  assign head_len  = read_len_q[0];
  assign head_left = head_len - {beat_done_q, 4'b0000};
  assign head_last = head_left <= len_t'(AxiStrbWidth);

  always_comb begin
    if (rst_ni) begin
      if (dout_rd_ready_i) begin
        assume (reads_q < ReadCountWidth'(DmaReads));
      end
      if (dout_data_valid_i) begin
        assume (reads_q != '0);
      end
    end
  end

  assign dout_data_valid = dout_data_valid_i;
  assign dout_data.data = dout_data_i;
  assign dout_data.nbytes = head_last ? 5'(head_left) : 5'd16;
  assign dout_data.last = head_last;
  assign dout_data.err = dout_data_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q     <= '0;
      beat_done_q <= '0;
    end else begin
      reads_q <= reads_q + ReadCountWidth'(read_fire)
               - ReadCountWidth'(dout_data_valid_i && head_last);
      if (dout_data_valid_i) begin
        beat_done_q <= head_last ? '0 : beat_done_q + 1'b1;
      end
    end
  end

  // The read queue shifts toward slot 0 as reads finish.
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < DmaReads; r++) begin
      if (dout_data_valid_i && head_last) begin
        if (r + 1 < DmaReads) begin
          read_len_q[r] <= read_len_q[r+1];
        end
        if (read_fire && 32'(reads_q) == r + 1) begin
          read_len_q[r] <= dout_rd.length;
        end
      end else if (read_fire && 32'(reads_q) == r) begin
        read_len_q[r] <= dout_rd.length;
      end
    end
  end

  // SEGMENT RECORDS
  // A segment record enters the Data Out buffer when the cursor opens it, and
  // an empty record only closes a discarded grant.
  logic seg_open;
  logic watch_open;
  logic granted_q;
  logic opened_q;
  len_t opened_end_q;  // end of the last segment opened for the watched tag

  assign seg_open = u_rtt.seg_open;
  assign watch_open = seg_open && u_rtt.seg_push.tag == tag_t'(watch_q)
                   && u_rtt.seg_push.offset <= watch_offset_q
                   && {1'b0, watch_offset_q}
                      < {1'b0, u_rtt.seg_push.offset} + 33'(u_rtt.seg_push.length);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q    <= 1'b0;
      opened_q     <= 1'b0;
      opened_end_q <= '0;
    end else begin
      if (watch_grant && fired.offset <= watch_offset_q
          && {1'b0, watch_offset_q} < {1'b0, fired.offset} + {1'b0, fired.count}) begin
        granted_q <= 1'b1;
      end
      if (watch_open) begin
        opened_q <= 1'b1;
      end
      if (seg_open && u_rtt.seg_push.tag == tag_t'(watch_q)) begin
        opened_end_q <= u_rtt.seg_push.offset + len_t'(u_rtt.seg_push.length);
      end
    end
  end

  // PROPERTIES
  // The watched byte goes into one segment at most, and only inside a grant.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (watch_open) begin
        byte_in_one_segment : assert (granted_q && !opened_q);
      end
      if (seg_open) begin
        segment_not_empty : assert (u_rtt.seg_push.length != '0 && !u_rtt.seg_push.empty);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The watched tag's bytes are granted below watch_next_q and opened below
  // opened_end_q, and the cursor and every queued grant of that tag lie between.
  logic cursor_on_watch;
  logic head_on_watch;
  logic ring_on_watch;
  mo_rtt_pkg::rtt_grant_t grant_head_rec;
  mo_rtt_pkg::rtt_grant_t grant_ring_rec;
  grant_t grant_head;
  grant_t grant_ring;
  logic grant_head_valid;
  logic grant_ring_valid;
  logic [LenWidth:0] cursor_end;
  logic [LenWidth:0] head_end;

  logic [DoutSegWidth-1:0] seg_size;

  assign seg_size = (glb_cfg_q.max_dout_seg < DoutSegWidth'(64)) ? DoutSegWidth'(64)
                  : {glb_cfg_q.max_dout_seg[DoutSegWidth-1:3], 3'b000};
  assign grant_head_valid = u_rtt.u_grants.out_valid_q;
  assign grant_head_rec = u_rtt.u_grants.gen_output_stage.out_data_q;
  assign grant_head = grant_head_rec.grant;
  assign grant_ring_valid = u_rtt.u_grants.gen_output_stage.gen_ring.ring_count_q != '0;
  assign grant_ring_rec = u_rtt.u_grants.gen_output_stage.gen_ring.ring_q[0];
  assign grant_ring = grant_ring_rec.grant;
  assign cursor_on_watch = u_rtt.cur_valid_q && u_rtt.cur_tag_q == tag_t'(watch_q);
  assign head_on_watch = grant_head_valid && grant_head.tag == tag_t'(watch_q);
  assign ring_on_watch = grant_ring_valid && grant_ring.tag == tag_t'(watch_q);
  assign cursor_end = {1'b0, u_rtt.cur_off_q} + {1'b0, u_rtt.cur_rem_q};
  assign head_end = {1'b0, grant_head.offset} + {1'b0, grant_head.count};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      granted_below : assert (granted_q == (watch_offset_q < watch_next_q));
      opened_below : assert (!opened_q || watch_offset_q < opened_end_q);
      opened_inside : assert (opened_end_q <= watch_next_q);
      next_in_range : assert ({1'b0, watch_next_q} <= {1'b0, MaxTransferBytes});
      fifo_count :
      assert (u_rtt.u_grants.count_q
                           == u_rtt.u_grants.gen_output_stage.gen_ring.ring_count_q
                              + 2'(u_rtt.u_grants.out_valid_q)
                           && (!grant_ring_valid || grant_head_valid)
                           && u_rtt.u_grants.gen_output_stage.gen_ring.ring_count_q <= 2'd1);
      if (grant_head_valid) begin
        head_nonzero : assert (grant_head.count != '0 && 32'(grant_head.tag) < NumTags);
      end
      if (grant_head_valid && grant_head_rec.query) begin
        head_query_short : assert (grant_head.count <= len_t'(mo_rtt_pkg::QuerySegBytes));
      end
      if (grant_ring_valid) begin
        ring_nonzero : assert (grant_ring.count != '0 && 32'(grant_ring.tag) < NumTags);
      end
      if (grant_ring_valid && grant_ring_rec.query) begin
        ring_query_short : assert (grant_ring.count <= len_t'(mo_rtt_pkg::QuerySegBytes));
      end
      if (u_rtt.cur_valid_q && u_rtt.cur_query_q) begin
        cursor_query_one :
        assert (u_rtt.cur_seg_q == mo_rtt_pkg::QuerySegBytes && !u_rtt.cur_more);
      end
      if (u_rtt.cur_valid_q || grant_head_valid) begin
        max_seg_settled : assert (u_rtt.max_seg_q == seg_size);
      end
      if (u_rtt.cur_valid_q) begin
        cursor_split :
        assert (u_rtt.cur_rem_q != '0 && u_rtt.cur_seg_q >= 17'd64 && u_rtt.cur_seg_q[2:0] == '0
                && u_rtt.cur_more == (u_rtt.cur_rem_q > len_t'(u_rtt.cur_seg_q))
                && u_rtt.cur_off_next == u_rtt.cur_off_q + len_t'(u_rtt.cur_seg_q)
                && u_rtt.cur_rem_next == u_rtt.cur_rem_q - len_t'(u_rtt.cur_seg_q)
                && u_rtt.cur_len_q == (u_rtt.cur_more ? u_rtt.cur_seg_q
                                                     : u_rtt.cur_rem_q[DoutSegWidth-1:0]));
      end
      cursor_flag_copies :
      assert (u_rtt.cur_loaded_off_q == u_rtt.cur_loaded_q
              && u_rtt.cur_loaded_off_step_q == u_rtt.cur_loaded_q
              && u_rtt.cur_loaded_rem_q == u_rtt.cur_loaded_q
              && u_rtt.cur_loaded_rem_step_q == u_rtt.cur_loaded_q);
      request_skid : assert (!u_rtt.skid_valid_q || u_rtt.dout_rd_valid_q);
      if (u_rtt.cur_valid_q) begin
        cursor_tag_copies :
        assert (u_rtt.cur_tag_mark_q == u_rtt.cur_tag_q && u_rtt.cur_tag_stop_q == u_rtt.cur_tag_q);
        cursor_stop : assert (u_rtt.cur_stop_q == u_rtt.stop[tag_idx_t'(u_rtt.cur_tag_q)]);
        cursor_slots : assert (u_rtt.cur_slots_q == u_rtt.first_slots(u_rtt.cur_len_q));
      end
      if (u_rtt.seg_active_q) begin
        segment_slots : assert (u_rtt.seg_slots_q == u_rtt.first_slots(u_rtt.seg_rem_q));
      end
      if (cursor_on_watch) begin
        cursor_inside :
        assert (opened_end_q <= u_rtt.cur_off_q && cursor_end <= {1'b0, watch_next_q});
      end
      if (head_on_watch) begin
        head_inside :
        assert (grant_head.count != '0 && opened_end_q <= grant_head.offset
                              && head_end <= {1'b0, watch_next_q}
                              && (!cursor_on_watch || cursor_end <= {1'b0, grant_head.offset}));
      end
      if (ring_on_watch) begin
        ring_inside :
        assert (grant_ring.count != '0 && opened_end_q <= grant_ring.offset
                              && {1'b0, grant_ring.offset} + {1'b0, grant_ring.count}
                                 <= {1'b0, watch_next_q}
                              && (!cursor_on_watch || cursor_end <= {1'b0, grant_ring.offset})
                              && (!head_on_watch || head_end <= {1'b0, grant_ring.offset}));
      end
      max_seg_range : assert (u_rtt.max_seg_q >= 17'd64 && u_rtt.max_seg_q[2:0] == '0);
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_open : cover (watch_open);
      cover_open_later : cover (watch_open && u_rtt.seg_push.offset != '0 && opened_end_q != '0);
      cover_open_query : cover (watch_open && u_rtt.seg_push.query);
    end
  end

endmodule
