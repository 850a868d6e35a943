// Scatter list prefetch: per-tag list cache, group reads and command release.
module mo_dma_list
  import mo_pkg::*;
  import mo_dma_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1,
    localparam int unsigned CacheAddrWidth = TagIdxWidth + SlotIdxWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Registered allocation, with room checked one cycle ahead
    input  logic   alloc_valid_i,
    output logic   alloc_room_o,   // room for one more beside alloc_valid_i
    // Only the list fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_t alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic   alloc_list_i,   // list entries needed before the command
    input  logic   alloc_skip_i,   // descriptor failed its checks

    // Command release
    output logic cmd_go_valid_o,
    input  logic cmd_go_ready_i,
    output tag_t cmd_go_tag_o,

    // Group releases from the two cursors
    input  logic [1:0] rel_valid_i,
    output logic [1:0] rel_ready_o,
    input  tag_t [1:0] rel_tag_i,
    input  logic [1:0] rel_group_i,

    // Entry reads from the two cursors, data a cycle after the grant
    input  logic   [1:0]                     ent_req_i,
    output logic   [1:0]                     ent_gnt_o,
    input  logic   [1:0][CacheAddrWidth-1:0] ent_addr_i,
    output entry_t                           ent_data_o,

    // List reads
    output logic       list_req_valid_o,
    input  logic       list_req_ready_i,
    output list_rd_t   list_req_o,
    // A failed group is marked valid all the same, because the tag's dead flag
    // already stops its data.
    // verilator lint_off UNUSEDSIGNAL
    input  logic       list_beat_valid_i,
    input  list_beat_t list_beat_i,
    input  logic       list_done_valid_i,
    input  list_done_t list_done_i,
    // verilator lint_on UNUSEDSIGNAL

    // Per-tag state
    output logic [NumTags-1:0][CacheGroups-1:0] group_valid_o,
    output logic [NumTags-1:0]                  pending_o
);

  localparam int unsigned AllocDepth = 4;
  localparam int unsigned GoDepth = 4;
  localparam int unsigned GoCountWidth = $clog2(GoDepth + 1);
  localparam int unsigned PendWidth = 3;

  typedef struct packed {
    tag_t        tag;
    logic        skip;        // descriptor failed its checks
    logic        list;        // list entries needed before the command
    addr_t       list_addr;
    logic [15:0] list_count;
  } alloc_rec_t;

  typedef struct packed {
    addr_t       addr;   // next 64-byte line of the list
    logic [15:0] left;   // entries not yet read
    logic        group;  // group the next read fills
  } fetch_state_t;

  typedef enum logic [2:0] {
    StIdle,
    StState,
    StFetch,
    StAddLow,
    StAddHigh,
    StWrite
  } state_e;

  logic       [2:0] alloc_count;
  // The release queue's own ready throttles it.
  // verilator lint_off UNUSEDSIGNAL
  logic       [2:0] rel_count;
  // verilator lint_on UNUSEDSIGNAL

  // ALLOCATION QUEUE
  alloc_rec_t       alloc_rec;
  logic             alloc_head_valid;
  logic             alloc_pop;
  alloc_rec_t       alloc_head;

  logic             alloc_in_ready;

  assign alloc_rec.tag        = alloc_i.tag;
  assign alloc_rec.skip       = alloc_skip_i;
  assign alloc_rec.list       = alloc_list_i;
  assign alloc_rec.list_addr  = alloc_i.list_addr;
  assign alloc_rec.list_count = alloc_i.list_count;

  // The allocation reaches this queue a cycle after its handshake, so the ready
  // of the handshake leaves room for the one still on its way.
  assign alloc_room_o         = 32'(alloc_count) + 32'(alloc_valid_i) < AllocDepth;

  mo_fifo #(
      .data_t(alloc_rec_t),
      .Depth (AllocDepth)
  ) u_alloc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_valid_i),
      .in_ready_o (alloc_in_ready),
      .in_data_i  (alloc_rec),
      .out_valid_o(alloc_head_valid),
      .out_ready_i(alloc_pop),
      .out_data_o (alloc_head),
      .count_o    (alloc_count)
  );

  // RELEASE QUEUE
  logic rel_push;
  logic rel_in_ready;
  tag_t rel_in_tag;
  logic rel_in_group;
  logic rel_head_valid;
  logic rel_pop;
  tag_t rel_head;

  assign rel_ready_o[0] = rel_in_ready;
  assign rel_ready_o[1] = rel_in_ready && !rel_valid_i[0];
  assign rel_push       = |rel_valid_i && rel_in_ready;
  assign rel_in_tag     = rel_valid_i[0] ? rel_tag_i[0] : rel_tag_i[1];
  assign rel_in_group   = rel_valid_i[0] ? rel_group_i[0] : rel_group_i[1];

  // The Data In cursor can take the input from a waiting release of the Data
  // Out cursor, so each cursor checks its own release handshake.
  mo_fifo #(
      .data_t          (tag_t),
      .Depth           (4),
      .CheckInputStable(1'b0)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (|rel_valid_i),
      .in_ready_o (rel_in_ready),
      .in_data_i  (rel_in_tag),
      .out_valid_o(rel_head_valid),
      .out_ready_i(rel_pop),
      .out_data_o (rel_head),
      .count_o    (rel_count)
  );

  // FINISHED GROUP READS
  // A finished group read is taken a cycle after the read channel reports it, to
  // keep the read data path off the release queue and the per-tag counts.
  logic done_valid_q;
  tag_t done_tag_q;
  logic done_group_q;
  logic done_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_tag_q   <= '0;
      done_group_q <= 1'b0;
      done_first_q <= 1'b0;
    end else begin
      done_valid_q <= list_done_valid_i;
      if (list_done_valid_i) begin
        done_tag_q   <= list_done_i.tag;
        done_group_q <= list_done_i.group;
        done_first_q <= list_done_i.first;
      end
    end
  end

  // COMMAND RELEASE QUEUE
  logic                    go_push;
  logic                    go_in_ready;
  tag_t                    go_tag;
  logic [GoCountWidth-1:0] go_count;
  logic [GoCountWidth-1:0] go_reserved_q;
  logic                    go_room;
  logic                    go_land;
  logic                    go_direct;

  // A first group read reserves its release slot, so a landing never finds the queue full.
  assign go_room = (32'(go_count) + 32'(go_reserved_q)) < GoDepth;
  assign go_land = done_valid_q && done_first_q;
  assign go_push = go_land || go_direct;
  assign go_tag  = go_land ? done_tag_q : alloc_head.tag;

  mo_fifo #(
      .data_t(tag_t),
      .Depth (GoDepth)
  ) u_go_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (go_push),
      .in_ready_o (go_in_ready),
      .in_data_i  (go_tag),
      .out_valid_o(cmd_go_valid_o),
      .out_ready_i(cmd_go_ready_i),
      .out_data_o (cmd_go_tag_o),
      .count_o    (go_count)
  );

  // FETCH STATE TABLE
  logic                           state_rd;
  logic                           state_wr;
  logic         [TagIdxWidth-1:0] state_tag;
  fetch_state_t                   state_rdata;
  fetch_state_t                   state_wdata;

  mo_ram_2p #(
      .Width($bits(fetch_state_t)),
      .Depth(NumTags)
  ) u_state_ram (
      .clk_i    (clk_i),
      .rd_req_i (state_rd),
      .rd_addr_i(state_tag),
      .rd_data_o(state_rdata),
      .wr_req_i (state_wr),
      .wr_addr_i(state_tag),
      .wr_data_i(state_wdata)
  );

  // FETCH SEQUENCER
  state_e        state_q;
  tag_t          work_tag_q;
  addr_t         work_addr_q;
  logic   [15:0] work_left_q;
  logic          work_group_q;
  logic   [ 1:0] work_slot_q;
  logic          work_first_q;
  logic          work_alloc_q;
  logic          work_carry_q;
  logic   [15:0] work_mid_next_q;  // address bits 47:32 plus one
  logic          work_mid_full_q;  // address bits 47:32 all ones
  logic   [15:0] work_top_next_q;  // address bits 63:48 plus one
  logic   [ 2:0] fetch_beats;
  logic   [ 2:0] fetch_beats_q;  // beats of the read just taken
  logic          fetch_fire;
  logic          noop_fire;

  assign fetch_beats = (work_left_q < 16'(GroupEntries - 32'(work_slot_q)))
                     ? 3'(work_left_q) : 3'(GroupEntries - 32'(work_slot_q));

  assign list_req_valid_o = state_q == StFetch;
  assign list_req_o.tag = work_tag_q;
  assign list_req_o.group = work_group_q;
  assign list_req_o.first_slot = work_slot_q;
  assign list_req_o.beats = fetch_beats;
  assign list_req_o.first = work_first_q;
  assign list_req_o.addr = work_addr_q;
  assign fetch_fire = list_req_valid_o && list_req_ready_i;

  assign state_tag = (state_q == StIdle) ? TagIdxWidth'(rel_head) : TagIdxWidth'(work_tag_q);
  // Refills go first, because a streaming tag must never wait behind an
  // allocation that is itself waiting for the command queue to drain.
  assign state_rd = (state_q == StIdle) && rel_head_valid;
  assign state_wr = state_q == StWrite;
  assign state_wdata.addr = work_addr_q;
  assign state_wdata.left = work_left_q;
  assign state_wdata.group = work_group_q;

  always_comb begin
    alloc_pop = 1'b0;
    go_direct = 1'b0;
    if (state_q == StIdle && alloc_head_valid && !rel_head_valid) begin
      if (alloc_head.skip) begin
        alloc_pop = 1'b1;
      end else if (!alloc_head.list) begin
        go_direct = go_room && !go_land;
        alloc_pop = go_direct;
      end else begin
        alloc_pop = go_room;
      end
    end
  end

  assign rel_pop   = state_rd;
  assign noop_fire = (state_q == StState) && (state_rdata.left == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      work_tag_q    <= '0;
      work_addr_q   <= '0;
      work_left_q   <= '0;
      work_group_q  <= 1'b0;
      work_slot_q   <= '0;
      work_first_q  <= 1'b0;
      work_alloc_q  <= 1'b0;
      work_carry_q  <= 1'b0;
      fetch_beats_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (state_rd) begin
            work_tag_q   <= rel_head;
            work_first_q <= 1'b0;
            work_alloc_q <= 1'b0;
            state_q      <= StState;
          end else if (alloc_head_valid && alloc_head.list && !alloc_head.skip && go_room) begin
            work_tag_q   <= alloc_head.tag;
            work_addr_q  <= alloc_head.list_addr;
            work_left_q  <= alloc_head.list_count;
            work_group_q <= 1'b0;
            work_slot_q  <= alloc_head.list_addr[5:4];
            work_first_q <= 1'b1;
            work_alloc_q <= 1'b1;
            state_q      <= StFetch;
          end
        end
        StState: begin
          work_addr_q  <= state_rdata.addr;
          work_left_q  <= state_rdata.left;
          work_group_q <= state_rdata.group;
          work_slot_q  <= '0;
          state_q      <= noop_fire ? StIdle : StFetch;
        end
        StFetch: begin
          if (fetch_fire) begin
            fetch_beats_q <= fetch_beats;
            state_q       <= StAddLow;
          end
        end
        // The count is lowered here from the registered beats, so the beat
        // compare and the subtraction fall in different cycles.
        StAddLow: begin
          work_left_q <= work_left_q - 16'(fetch_beats_q);
          {work_carry_q, work_addr_q[31:6]} <= {1'b0, work_addr_q[31:6]} + 27'd1;
          work_addr_q[5:0] <= '0;
          state_q <= StAddHigh;
        end
        StAddHigh: begin
          if (work_carry_q) begin
            work_addr_q[47:32] <= work_mid_next_q;
          end
          if (work_carry_q && work_mid_full_q) begin
            work_addr_q[63:48] <= work_top_next_q;
          end
          work_group_q <= !work_group_q;
          work_slot_q  <= '0;
          work_first_q <= 1'b0;
          // At allocation both groups are read, the second one right after the first.
          if (work_alloc_q && work_first_q && work_left_q != '0) begin
            state_q <= StFetch;
          end else begin
            state_q <= StWrite;
          end
        end
        StWrite: begin
          state_q <= StIdle;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // UPPER ADDRESS
  // The upper half of the line address is incremented in two 16-bit parts from
  // flip-flops. They are formed in StAddLow, while bits 63:32 stay still.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_mid_next_q <= '0;
      work_mid_full_q <= 1'b0;
      work_top_next_q <= '0;
    end else if (state_q == StAddLow) begin
      work_mid_next_q <= work_addr_q[47:32] + 16'd1;
      work_mid_full_q <= &work_addr_q[47:32];
      work_top_next_q <= work_addr_q[63:48] + 16'd1;
    end
  end

  // GO RESERVATIONS
  logic go_reserve;

  assign go_reserve = fetch_fire && work_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_reserved_q <= '0;
    end else if (go_reserve && !go_land) begin
      go_reserved_q <= go_reserved_q + 1'b1;
    end else if (go_land && !go_reserve) begin
      go_reserved_q <= go_reserved_q - 1'b1;
    end
  end

  // LIST CACHE
  // The cursors' entry requests wait on their own dead flag lookups, so they
  // never reach the RAM pins. The RAM reads the address of a registered pick
  // in every cycle, and a request is granted only when its port is picked. A
  // port that is not picked waits one cycle. An idle pick returns to the Data
  // Out port, because its first entry read is on the write latency path.
  logic [               1:0] ent_gnt;
  logic [CacheAddrWidth-1:0] ent_rd_addr;
  logic [CacheAddrWidth-1:0] cache_wr_addr;
  logic                      pick_q;  // port whose address is read

  assign ent_gnt[0] = ent_req_i[0] && !pick_q;
  assign ent_gnt[1] = ent_req_i[1] && pick_q;
  assign ent_gnt_o = ent_gnt;
  assign ent_rd_addr = pick_q ? ent_addr_i[1] : ent_addr_i[0];
  assign cache_wr_addr = {TagIdxWidth'(list_beat_i.tag), list_beat_i.slot};

  // A granted cursor steps to its entry in the next cycle, so when both ports
  // ask the pick turns to the other one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b1;
    end else if (ent_req_i[0] && ent_req_i[1]) begin
      pick_q <= !pick_q;
    end else begin
      pick_q <= !ent_req_i[0];
    end
  end

  mo_ram_2p #(
      .Width(EntryWidth),
      .Depth(NumTags * CacheSlots)
  ) u_cache_ram (
      .clk_i    (clk_i),
      .rd_req_i (1'b1),
      .rd_addr_i(ent_rd_addr),
      .rd_data_o(ent_data_o),
      .wr_req_i (list_beat_valid_i),
      .wr_addr_i(cache_wr_addr),
      .wr_data_i(list_beat_i.entry)
  );

  // GROUP VALID FLAGS
  logic [NumTags-1:0][CacheGroups-1:0] group_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
    end else begin
      if (rel_push) begin
        group_valid_q[TagIdxWidth'(rel_in_tag)][rel_in_group] <= 1'b0;
      end
      if (done_valid_q) begin
        group_valid_q[TagIdxWidth'(done_tag_q)][done_group_q] <= 1'b1;
      end
      if (alloc_valid_i) begin
        group_valid_q[TagIdxWidth'(alloc_i.tag)] <= '0;
      end
    end
  end

  assign group_valid_o = group_valid_q;

  // PENDING COUNTS
  // Counted from a release or allocation read until its group has landed, so a
  // tag never retires while a list read could still write its cache.
  logic [PendWidth-1:0] pend_q[NumTags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTags; t++) begin
        pend_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        logic [1:0] inc;
        logic [1:0] dec;
        inc = 2'(rel_push && TagIdxWidth'(rel_in_tag) == TagIdxWidth'(t))
            + 2'(fetch_fire && work_alloc_q && TagIdxWidth'(work_tag_q) == TagIdxWidth'(t));
        dec = 2'(done_valid_q && TagIdxWidth'(done_tag_q) == TagIdxWidth'(t))
            + 2'(noop_fire && TagIdxWidth'(work_tag_q) == TagIdxWidth'(t));
        pend_q[t] <= pend_q[t] + PendWidth'(inc) - PendWidth'(dec);
      end
    end
  end

  // LIST WAIT FLAGS
  // A tag whose list must be read is pending from its allocation. It can wait
  // here for a free release slot for thousands of cycles and be answered
  // meanwhile, and its list read must not start on a tag that looks drained.
  // The pending count takes over at its first group read.
  logic [NumTags-1:0] wait_q;
  logic               wait_end;

  assign wait_end = fetch_fire && work_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      if (wait_end) begin
        wait_q[TagIdxWidth'(work_tag_q)] <= 1'b0;
      end
      if (alloc_valid_i) begin
        wait_q[TagIdxWidth'(alloc_i.tag)] <= alloc_rec.list && !alloc_rec.skip;
      end
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_pending
    assign pending_o[t] = (pend_q[t] != '0) || wait_q[t];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); alloc_fits_a :
  assert property (alloc_valid_i |-> alloc_in_ready);
  go_no_overflow_a :
  assert property (go_push |-> go_in_ready);
  go_reserved_a :
  assert property (go_land |-> go_reserved_q != '0);
  ent_one_grant_a :
  assert property ($onehot0(ent_gnt));
  ent_wait_a :
  assert property (ent_req_i[0] && !ent_gnt[0] ##1 ent_req_i[0] |-> ent_gnt[0]);
  ent_wait_dout_a :
  assert property (ent_req_i[1] && !ent_gnt[1] ##1 ent_req_i[1] && !ent_req_i[0] |-> ent_gnt[1]);
  list_req_stable_a :
  assert property (list_req_valid_o && !list_req_ready_i |=> list_req_valid_o && $stable(
      list_req_o
  ));
  fetch_nonzero_a :
  assert property (list_req_valid_o |-> fetch_beats != '0);
  wait_first_a :
  assert property (wait_end |-> wait_q[TagIdxWidth'(work_tag_q)]);
  for (genvar t = 0; t < NumTags; t++) begin : gen_pend_a
    pend_range_a :
    assert property (pend_q[t] <= PendWidth'(3));
  end
`endif

endmodule
