// Simulation checks of the four proved properties on the whole engine, bound into the top level.
module mo_fv_props
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 alloc_fire_i,
    input alloc_t               alloc_i,
    input logic   [NumTags-1:0] live_i,
    input logic   [NumTags-1:0] answered_i,
    input logic   [NumTags-1:0] dma_busy_i,
    input logic   [NumTags-1:0] grant_held_i,
    input logic                 cmd_done_valid_i,
    input tag_t                 cmd_done_tag_i,

    input logic   grant_valid_i,
    input logic   grant_ready_i,
    input grant_t grant_i,

    input logic    retire_valid_i,
    input logic    retire_ready_i,
    input retire_t retire_i,
    input logic    free_valid_i,
    input tag_t    free_tag_i,

    input logic        cpl_wr_valid_i,
    input logic        cpl_wr_ready_i,
    input cpl_wr_req_t cpl_wr_i,
    input logic        cpl_ack_valid_i,

    input logic [LinkDataWidth-1:0] link_data_i,
    input logic [LinkKeepWidth-1:0] link_keep_i,
    input logic                     link_last_i,
    input logic                     link_valid_i,
    input logic                     link_ready_i,
    input logic                     link_run_i,

    input glb_cfg_t                             glb_cfg_i,
    input tm_slot_req_t    [Cfg.NumTmSlots-1:0] tm_slot_req_i,
    input logic            [Cfg.NumTmSlots-1:0] tm_doorbell_i,
    input tm_slot_status_t [Cfg.NumTmSlots-1:0] tm_status_i,
    input logic                                 tm_req_valid_i,
    input logic                                 tm_req_ready_i,
    input tm_req_t                              tm_req_i,
    input logic                                 tm_cpl_valid_i,
    input logic                                 tm_cpl_ready_i,
    input tm_cpl_t                              tm_cpl_i,
    input logic                                 grant_lost_valid_i,
    input tag_t                                 grant_lost_tag_i,
    input logic            [       NumTags-1:0] scoped_i
);

  localparam int unsigned NumTmSlots = Cfg.NumTmSlots;
  localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1;
  // Two cycles per pick of every other tag, plus the picker and record stages
  localparam int unsigned RetireDepth = 2 * NumTags + 1;
  localparam int unsigned WaitWidth = $clog2(RetireDepth + 2);
  localparam int unsigned KeyWidth = QueueIdWidth + CmdIdWidth;

  typedef logic [TagIdxWidth-1:0] tag_idx_t;
  typedef logic [KeyWidth-1:0] key_t;

  // Entry writes in order, each marked as a command entry or another kind
  typedef struct packed {
    logic command;
    key_t key;
  } order_t;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic     retire_fire;
  logic     grant_fire;
  logic     write_fire;
  logic     link_fire;
  tag_idx_t alloc_idx;
  tag_idx_t retire_idx;
  tag_idx_t free_idx;
  tag_idx_t grant_idx;

  assign retire_fire = retire_valid_i && retire_ready_i;
  assign grant_fire  = grant_valid_i && grant_ready_i;
  assign write_fire  = cpl_wr_valid_i && cpl_wr_ready_i;
  assign link_fire   = link_valid_i && link_ready_i;
  assign alloc_idx   = tag_idx_t'(alloc_i.tag);
  assign retire_idx  = tag_idx_t'(retire_i.tag);
  assign free_idx    = tag_idx_t'(free_tag_i);
  assign grant_idx   = tag_idx_t'(grant_i.tag);

  // PER-TAG LIFETIME
  logic [NumTags-1:0] taken_q;  // retire record taken, tag not yet freed
  logic [NumTags-1:0] pending_q;  // command still held by the transmit builder
  logic [NumTags-1:0] written_q;  // completion entry written
  key_t key_q[NumTags];
  len_t granted_q[NumTags];  // end of the contiguous granted bytes
  len_t sent_q[NumTags];  // end of the Data Out bytes sent
  logic out_of_reset_q;

  // LINK PACKETS
  logic run_q;  // the engine's own copy of link_run_i
  logic [15:0] beat_q;
  logic [5:0] type_q;
  tag_t tag_q;
  len_t seg_len_q;
  len_t seg_off_q;
  logic dout_header_done;
  tag_idx_t seg_idx;
  len_t seg_beats;
  logic [15:0] data_beat;
  logic dout_data_beat;

  assign seg_idx          = tag_idx_t'(link_data_i[31:24]);
  assign dout_header_done = link_fire && beat_q == 16'(HeaderBeats - 1) && type_q == UpiuDataOut;
  assign seg_beats        = (seg_len_q + len_t'(7)) >> 3;
  assign data_beat        = beat_q - 16'(HeaderBeats);
  assign dout_data_beat   = link_fire && beat_q >= 16'(HeaderBeats) && type_q == UpiuDataOut;

  // The engine ends the open packet in every cycle in which its copy of the
  // run input is low, so the count starts again with the next packet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      beat_q <= '0;
    end else begin
      run_q <= link_run_i;
      if (!run_q) begin
        beat_q <= '0;
      end else if (link_fire) begin
        beat_q <= link_last_i ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_fire && beat_q == 16'd0) begin
      type_q <= link_data_i[5:0];
      tag_q  <= link_data_i[31:24];
    end
    if (link_fire && beat_q == 16'd1) begin
      seg_len_q <= link_data_i[31:0];
    end
    if (link_fire && beat_q == 16'd2) begin
      seg_off_q <= link_data_i[31:0];
    end
  end

  // ENTRY WRITES AND ACKNOWLEDGEMENTS
  cpl_entry_t  write_entry;
  key_t        write_key;
  order_t      write_order_q [    $];
  int unsigned acked_q       [key_t];
  logic        write_owned;
  logic        free_acked;
  tag_idx_t    write_idx;

  logic        write_command;

  assign write_entry   = cpl_wr_i.data;
  assign write_key     = {write_entry.sq_id, write_entry.cmd_id};
  assign write_command = write_fire && write_entry.kind == CplCommand;

  always_comb begin
    write_owned = 1'b0;
    write_idx   = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (!write_owned && taken_q[t] && !written_q[t] && key_q[t] == write_key) begin
        write_owned = 1'b1;
        write_idx   = tag_idx_t'(t);
      end
    end
  end

  always_comb begin
    free_acked = acked_q.exists(key_q[free_idx]) && acked_q[key_q[free_idx]] != 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_order_q.delete();
      acked_q.delete();
    end else begin
      if (write_fire) begin
        write_order_q.push_back('{command: write_entry.kind == CplCommand, key: write_key});
      end
      if (cpl_ack_valid_i && write_order_q.size() != 0) begin
        if (write_order_q[0].command) begin
          acked_q[write_order_q[0].key] = acked_q.exists(write_order_q[0].key) ?
              acked_q[write_order_q[0].key] + 1 : 1;
        end
        void'(write_order_q.pop_front());
      end
      if (free_valid_i && free_acked) begin
        acked_q[key_q[free_idx]] = acked_q[key_q[free_idx]] - 1;
      end
    end
  end

  // TAG STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      pending_q      <= '0;
      written_q      <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (cmd_done_valid_i) begin
        pending_q[tag_idx_t'(cmd_done_tag_i)] <= 1'b0;
      end
      if (write_command && write_owned) begin
        written_q[write_idx] <= 1'b1;
      end
      if (free_valid_i) begin
        taken_q[free_idx] <= 1'b0;
      end
      if (retire_fire) begin
        taken_q[retire_idx]   <= 1'b1;
        written_q[retire_idx] <= 1'b0;
      end
      if (alloc_fire_i) begin
        pending_q[alloc_idx] <= (alloc_i.error == ErrNone);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_fire) begin
      key_q[retire_idx] <= {retire_i.sq_id, retire_i.cmd_id};
    end
    if (alloc_fire_i) begin
      granted_q[alloc_idx] <= '0;
      sent_q[alloc_idx]    <= '0;
    end
    if (grant_fire) begin
      granted_q[grant_idx] <= grant_i.offset + grant_i.count;
    end
    if (dout_header_done) begin
      sent_q[tag_idx_t'(tag_q)] <= seg_off_q + seg_len_q;
    end
  end

  // NO TAG ALLOCATED WHILE LIVE
  // A tag is live from its allocation to its free.
  logic [NumTags-1:0] alloc_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_live_q <= '0;
    end else begin
      if (free_valid_i) begin
        alloc_live_q[free_idx] <= 1'b0;
      end
      if (alloc_fire_i) begin
        alloc_live_q[alloc_idx] <= 1'b1;
      end
    end
  end

  alloc_not_live_a :
  assert property (alloc_fire_i |-> !live_i[alloc_idx]);
  live_follows_a :
  assert property (live_i == alloc_live_q);
  retire_live_a :
  assert property (retire_valid_i |-> live_i[retire_idx]);
  free_taken_a :
  assert property (free_valid_i |-> taken_q[free_idx] && live_i[free_idx]);

  // DATA OUT INSIDE A GRANT AND SENT ONCE
  // Grants of a tag are contiguous from offset 0, so the granted bytes end at
  // granted_q and segments sent in increasing order are never sent twice.
  grant_contiguous_a :
  assert property (grant_fire |-> grant_i.offset == granted_q[grant_idx] && grant_i.count != '0
                   && {1'b0, grant_i.offset} + {1'b0, grant_i.count} <= {1'b0, MaxTransferBytes});
  grant_hold_a :
  assert property (grant_valid_i && !grant_ready_i |=> grant_valid_i && $stable(grant_i));
  dout_in_grant_a :
  assert property (dout_header_done |-> seg_off_q >= sent_q[tag_idx_t'(tag_q)]
                   && {1'b0, seg_off_q} + {1'b0, seg_len_q} <= {1'b0, granted_q[tag_idx_t'(tag_q)]});
  dout_length_a :
  assert property (dout_data_beat |-> 32'(data_beat) < seg_beats
                   && link_last_i == (32'(data_beat) + 1 == seg_beats)
                   && link_keep_i == (link_last_i && seg_len_q[2:0] != '0
                                      ? ~(8'hff << seg_len_q[2:0]) : 8'hff));

  // ONE COMPLETION PER DESCRIPTOR
  // The DMA raises no busy bit and the receive parser no grant for an answered tag.
  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    logic                 waiting;
    logic [WaitWidth-1:0] wait_q;

    busy_after_answer_a :
    assert property ($rose(dma_busy_i[t]) |-> !answered_i[t]);
    grant_after_answer_a :
    assert property ($rose(grant_held_i[t]) |-> !answered_i[t]);
    drained_while_taken_a :
    assert property (taken_q[t] |-> !dma_busy_i[t]);

    // RETIRE WITHIN A DEPTH OF THE ANSWER
    // A tag in a slot's scope waits for that slot's result.
    assign waiting = live_i[t] && answered_i[t] && !dma_busy_i[t] && !grant_held_i[t]
                  && !pending_q[t] && !taken_q[t] && !scoped_i[t]
                  && !(retire_valid_i && retire_idx == tag_idx_t'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!waiting) begin
        wait_q <= '0;
      end else if (wait_q <= WaitWidth'(RetireDepth)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    retire_in_depth_a :
    assert property (wait_q < WaitWidth'(RetireDepth));
  end

  retire_accepted_a :
  assert property (out_of_reset_q |-> retire_ready_i);
  retire_drained_a :
  assert property (retire_fire |-> !taken_q[retire_idx] && !dma_busy_i[retire_idx]);
  write_owned_a :
  assert property (write_command |-> write_owned);
  ack_expected_a :
  assert property (cpl_ack_valid_i |-> write_order_q.size() != 0);
  tm_cpl_hold_a :
  assert property (tm_cpl_valid_i && !tm_cpl_ready_i |=> tm_cpl_valid_i && $stable(tm_cpl_i));

  // TASK MANAGEMENT INPUTS OF RECOVERY
  tm_req_hold_a :
  assert property (tm_req_valid_i && !tm_req_ready_i |=> tm_req_valid_i && $stable(tm_req_i));
  esc_doorbell_a :
  assert property (!tm_doorbell_i[EscSlot]);
  grant_lost_range_a :
  assert property (grant_lost_valid_i |-> 32'(grant_lost_tag_i) < NumTags);
  timer_range_a :
  assert property (out_of_reset_q |-> glb_cfg_i.tick_cycles >= 16'd256 && glb_cfg_i.tm_timeout != '0);

  for (genvar s = 0; s < NumTmSlots; s++) begin : gen_slot
    slot_req_stable_a :
    assert property (out_of_reset_q && tm_status_i[s].busy |-> $stable(tm_slot_req_i[s]));
  end

  free_after_ack_a :
  assert property (free_valid_i |-> written_q[free_idx] && free_acked);

endmodule

bind mo_ufshc mo_fv_props #(
    .Cfg(Cfg)
) u_fv_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_fire_i      (alloc_fire),
    .alloc_i           (alloc),
    .live_i            (tag_live),
    .answered_i        (tag_answered),
    .dma_busy_i        (dma_busy),
    .grant_held_i      (grant_held),
    .cmd_done_valid_i  (cmd_done_valid),
    .cmd_done_tag_i    (cmd_done_tag),
    .grant_valid_i     (grant_valid),
    .grant_ready_i     (grant_ready),
    .grant_i           (grant),
    .retire_valid_i    (retire_valid),
    .retire_ready_i    (retire_ready),
    .retire_i          (retire),
    .free_valid_i      (free_valid),
    .free_tag_i        (free_tag),
    .cpl_wr_valid_i    (cpl_wr_valid),
    .cpl_wr_ready_i    (cpl_wr_ready),
    .cpl_wr_i          (cpl_wr),
    .cpl_ack_valid_i   (cpl_ack_valid),
    .link_data_i       (link_tx_data_o),
    .link_keep_i       (link_tx_keep_o),
    .link_last_i       (link_tx_last_o),
    .link_valid_i      (link_tx_valid_o),
    .link_ready_i      (link_tx_ready_i),
    .link_run_i        (link_run_i),
    .glb_cfg_i         (glb_cfg),
    .tm_slot_req_i     (tm_slot_req),
    .tm_doorbell_i     (tm_doorbell),
    .tm_status_i       (tm_status),
    .tm_req_valid_i    (tm_req_valid),
    .tm_req_ready_i    (tm_req_ready),
    .tm_req_i          (tm_req),
    .tm_cpl_valid_i    (tm_cpl_valid),
    .tm_cpl_ready_i    (tm_cpl_ready),
    .tm_cpl_i          (tm_cpl),
    .grant_lost_valid_i(grant_lost_valid),
    .grant_lost_tag_i  (grant_lost_tag),
    .scoped_i          (u_tm.scoped)
);
