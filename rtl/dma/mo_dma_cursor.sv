// Per-tag list cursor that cuts a transfer into chunks inside one entry and one 256-byte line.
module mo_dma_cursor
  import mo_pkg::*;
  import mo_dma_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    parameter bit RespBuf = 1'b0,  // also serves response buffer writes
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned TagIdxWidth = (NumTags > 1) ? $clog2(NumTags) : 1,
    localparam int unsigned CacheAddrWidth = TagIdxWidth + SlotIdxWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, already fired at the top level
    input logic   alloc_valid_i,
    // Only the list and response buffer fields are kept here.
    // verilator lint_off UNUSEDSIGNAL
    input alloc_t alloc_i,
    // verilator lint_on UNUSEDSIGNAL

    // Requests
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  cursor_req_t req_i,
    input  logic        cut_i,        // the current request's packet ended early
    input  len_t        cut_left_i,   // bytes of that packet that never came

    // List cache
    input  logic   [       NumTags-1:0][CacheGroups-1:0] group_valid_i,
    output logic                                         ent_req_o,
    input  logic                                         ent_gnt_i,
    output logic   [CacheAddrWidth-1:0]                  ent_addr_o,
    input  entry_t                                       ent_data_i,
    output logic                                         rel_valid_o,
    input  logic                                         rel_ready_i,
    output tag_t                                         rel_tag_o,
    output logic                                         rel_group_o,

    // Tag errors
    input  logic     [NumTags-1:0] dead_i,
    input  logic     [NumTags-1:0] resp_dead_i,   // dead for response buffer writes
    output logic                   dead_valid_o,
    output tag_t                   dead_tag_o,
    output logic                   err_valid_o,
    input  logic                   err_ready_i,
    output dma_err_t               err_o,

    // Chunks
    output logic   chunk_valid_o,
    input  logic   chunk_ready_i,
    output chunk_t chunk_o,

    // Busy events
    output logic made_valid_o,
    output tag_t made_tag_o,
    output logic done_valid_o,
    output tag_t done_tag_o,

    // Tags with bytes of a cut request still to pass over
    output logic [NumTags-1:0] walk_o
);

  localparam int unsigned RespWidth = RespBuf ? (AddrWidth + 16) : 1;
  localparam int unsigned SkipWidth = RespBuf ? LenWidth : 1;  // only Data In requests are cut

  typedef struct packed {
    list_idx_t list_end;  // one past the last entry
    logic [1:0] list_start;  // first entry inside the first 64-byte line
    logic [RespWidth-1:0] resp;
  } static_t;

  typedef struct packed {
    logic [SkipWidth-1:0] skip;   // bytes to pass over before the next request
    list_idx_t            index;
    addr_t                addr;
    len_t                 left;
  } cursor_t;

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StRun,
    StUpdate,
    StEntry,
    StRelease,
    StError,
    StWrite
  } state_e;

  state_e  state_q;

  // STATIC FIELDS
  static_t static_wdata;
  // The response field is a placeholder bit when there is no response buffer.
  // verilator lint_off UNUSEDSIGNAL
  static_t static_rdata;
  // verilator lint_on UNUSEDSIGNAL

  assign static_wdata.list_end   = list_idx_t'(alloc_i.list_addr[5:4]) + list_idx_t'(alloc_i.list_count);
  assign static_wdata.list_start = alloc_i.list_addr[5:4];
  // RESPONSE BUFFER FIELDS
  addr_t        resp_addr;
  logic  [15:0] resp_len;

  if (RespBuf) begin : gen_resp_field
    assign static_wdata.resp = {alloc_i.resp_len, alloc_i.resp_addr};
    assign resp_addr = static_rdata.resp[AddrWidth-1:0];
    assign resp_len = static_rdata.resp[RespWidth-1:AddrWidth];
  end else begin : gen_no_resp_field
    assign static_wdata.resp = '0;
    assign resp_addr = '0;
    assign resp_len = '0;
  end

  // REQUEST LOAD
  // A background walk takes the cursor when no request waits, or after a hit
  // has waited behind three requests.
  logic        walk_hit;
  tag_t        walk_tag;
  logic        walk_starved;
  logic        walk_start;
  logic        load_fire;
  cursor_req_t load_req;

  assign req_ready_o = (state_q == StIdle) && !(walk_hit && walk_starved);
  assign walk_start  = (state_q == StIdle) && walk_hit && (walk_starved || !req_valid_i);
  assign load_fire   = (req_valid_i && req_ready_o) || walk_start;

  always_comb begin
    load_req = req_i;
    if (walk_start) begin
      load_req.tag    = walk_tag;
      load_req.length = '0;
      load_req.resp   = 1'b0;
    end
  end

  mo_ram_2p #(
      .Width($bits(static_t)),
      .Depth(NumTags)
  ) u_static_ram (
      .clk_i    (clk_i),
      .rd_req_i (load_fire),
      .rd_addr_i(TagIdxWidth'(load_req.tag)),
      .rd_data_o(static_rdata),
      .wr_req_i (alloc_valid_i),
      .wr_addr_i(TagIdxWidth'(alloc_i.tag)),
      .wr_data_i(static_wdata)
  );

  // CURSOR TABLE
  cursor_t                   cursor_rdata;
  cursor_t                   cursor_wdata;
  logic                      cursor_wr;
  logic        [NumTags-1:0] fresh_q;
  cursor_req_t               req_q;
  logic                      fresh_hit_q;

  mo_ram_2p #(
      .Width($bits(cursor_t)),
      .Depth(NumTags)
  ) u_cursor_ram (
      .clk_i    (clk_i),
      .rd_req_i (load_fire),
      .rd_addr_i(TagIdxWidth'(load_req.tag)),
      .rd_data_o(cursor_rdata),
      .wr_req_i (cursor_wr),
      .wr_addr_i(TagIdxWidth'(req_q.tag)),
      .wr_data_i(cursor_wdata)
  );

  // A freshly allocated tag starts at its first entry whatever the table holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
    end else begin
      if (cursor_wr) begin
        fresh_q[TagIdxWidth'(req_q.tag)] <= 1'b0;
      end
      if (alloc_valid_i) begin
        fresh_q[TagIdxWidth'(alloc_i.tag)] <= 1'b1;
      end
    end
  end

  // WORKING CURSOR
  list_idx_t        index_q;
  list_idx_t        end_q;
  addr_t            addr_q;
  len_t             left_q;  // bytes left in the current entry
  len_t             req_left_q;  // bytes left in the request
  len_t             walk_left_q;  // bytes still to pass over without output
  // The Data Out table keeps a placeholder bit of it, because those requests are never cut.
  // verilator lint_off UNUSEDSIGNAL
  len_t             defer_q;  // bytes of a cut request to pass over next time
  // verilator lint_on UNUSEDSIGNAL
  logic             walk_q;  // the step in StUpdate was a pass-over
  logic             walk_on_q;  // walk_left_q is not zero
  logic             cut_fit_q;  // no more than the missing bytes are left
  logic             silent_q;  // bytes past the response buffer are dropped without error
  logic             first_q;
  chunk_len_t       len_q;
  logic             carry_q;
  logic             drop_q;
  logic             entry_err_q;
  logic             walk_req_q;  // the request is a background walk
  logic             progress_q;  // the walk has stepped since it was loaded

  logic             tag_dead;
  logic             past_end;
  logic             group_ready;
  logic       [8:0] line_room;
  chunk_len_t       entry_cap;
  chunk_len_t       req_cap;
  chunk_len_t       chunk_len;
  chunk_len_t       drop_len;
  logic             run_drop;
  logic             run_chunk;
  logic             run_walk;
  logic             run_cut;
  logic             walking;
  len_t             need;
  logic             out_free;
  logic       [8:0] low_sum;
  logic             group_wait;
  logic             walk_stepped;
  logic             walk_yield;

  // A cut request leaves its unsent bytes to the tag's next request, which passes
  // over them first. The receive stream then never waits for a long list walk.
  assign walking = RespBuf && walk_on_q;
  assign need = walking ? walk_left_q : req_left_q;
  assign tag_dead = (RespBuf && req_q.resp) ? resp_dead_i[TagIdxWidth'(req_q.tag)]
                                             : dead_i[TagIdxWidth'(req_q.tag)];
  assign past_end = (left_q == '0) && (index_q >= end_q);
  assign group_ready = group_valid_i[TagIdxWidth'(req_q.tag)][index_q[2]];

  // A background walk hands the cursor back to a waiting request once it has
  // stepped, or at once while its entries are still being read. The entry read
  // and the walk step are masked by the first case only, because the second
  // excludes both, which keeps the group lookup off the entry read.
  assign group_wait = (left_q == '0) && !past_end && !group_ready;
  assign walk_stepped = (state_q == StRun) && walk_req_q && walking && !tag_dead && req_valid_i
                      && progress_q;
  assign walk_yield   = walk_stepped
                      || ((state_q == StRun) && walk_req_q && walking && !tag_dead && req_valid_i
                          && group_wait);

  // Chunk length is the least of line room, entry left and request left, all
  // capped at 256 so the compares stay nine bits wide. The candidate sums are
  // formed beside the compares, so the low address add does not wait for them.
  logic [8:0] entry_sum;
  logic [8:0] req_sum;
  logic       entry_in_line;
  logic       req_in_line;
  logic       req_in_entry;
  logic       pick_req;
  logic       pick_entry;

  assign line_room = 9'd256 - {1'b0, addr_q[7:0]};
  assign entry_cap = (left_q[LenWidth-1:8] != '0) ? 9'd256 : {1'b0, left_q[7:0]};
  chunk_len_t walk_cap;
  chunk_len_t plain_cap;

  assign walk_cap      = (walk_left_q[LenWidth-1:8] != '0) ? 9'd256 : {1'b0, walk_left_q[7:0]};
  assign plain_cap     = (req_left_q[LenWidth-1:8] != '0) ? 9'd256 : {1'b0, req_left_q[7:0]};
  assign req_cap       = walking ? walk_cap : plain_cap;
  assign drop_len      = req_cap;

  assign entry_sum     = {1'b0, addr_q[7:0]} + entry_cap;
  assign req_sum       = {1'b0, addr_q[7:0]} + req_cap;
  assign entry_in_line = !entry_sum[8];
  assign req_in_line   = !req_sum[8];
  assign req_in_entry  = req_cap < entry_cap;
  assign pick_req      = req_in_line && req_in_entry;
  assign pick_entry    = !pick_req && entry_in_line;

  always_comb begin
    if (pick_req) begin
      chunk_len = req_cap;
      low_sum   = req_sum;
    end else if (pick_entry) begin
      chunk_len = entry_cap;
      low_sum   = entry_sum;
    end else begin
      chunk_len = line_room;
      low_sum   = 9'd256;
    end
  end

  // CHUNK OUTPUT
  logic   chunk_valid_q;
  chunk_t chunk_q;

  assign out_free = !chunk_valid_q || chunk_ready_i;
  assign run_cut = (state_q == StRun) && cut_i && cut_fit_q && !walking && (req_left_q != '0);
  assign run_walk = (state_q == StRun) && walking && !tag_dead && !walk_stepped && (left_q != '0);
  assign run_drop  = (state_q == StRun) && !walking && !run_cut && (req_left_q != '0) && out_free
                   && (tag_dead || (past_end && (silent_q || entry_err_q)));
  assign run_chunk = (state_q == StRun) && !walking && !run_cut && (req_left_q != '0) && out_free
                   && !tag_dead && (left_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (out_free) begin
      chunk_valid_q <= run_drop || run_chunk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_drop || run_chunk) begin
      chunk_q.tag   <= req_q.tag;
      chunk_q.addr  <= addr_q;
      chunk_q.len   <= run_drop ? drop_len : chunk_len;
      chunk_q.drop  <= run_drop;
      chunk_q.first <= first_q;
      chunk_q.last  <= req_left_q == LenWidth'(run_drop ? drop_len : chunk_len);
    end
  end

  assign chunk_valid_o = chunk_valid_q;
  assign chunk_o       = chunk_q;
  assign made_valid_o  = run_chunk;
  assign made_tag_o    = req_q.tag;

  // SEQUENCER
  logic entry_fire;
  logic entry_zero;
  logic last_of_group;

  assign ent_req_o     = (state_q == StRun) && (need != '0) && !tag_dead && !run_cut
                       && !walk_stepped && (left_q == '0) && !past_end && group_ready;
  assign ent_addr_o = {TagIdxWidth'(req_q.tag), index_q[SlotIdxWidth-1:0]};
  assign entry_fire = ent_req_o && ent_gnt_i;
  assign entry_zero = ent_data_i.len == '0;
  assign last_of_group = index_q[1:0] == 2'd3;

  assign rel_valid_o = state_q == StRelease;
  assign rel_tag_o = req_q.tag;
  // The index has already moved past the group's last entry.
  assign rel_group_o = !index_q[2];

  assign err_valid_o = state_q == StError;
  assign err_o.tag = req_q.tag;
  assign err_o.code = ErrListEntry;
  assign err_o.info = 16'(index_q);

  // The error is raised once per request, and the dead flag keeps later ones quiet.
  assign dead_valid_o = (state_q == StError) && err_ready_i;
  assign dead_tag_o = req_q.tag;

  assign cursor_wr = (state_q == StWrite) && !req_q.resp;
  assign cursor_wdata.skip = SkipWidth'(defer_q);
  assign cursor_wdata.index = index_q;
  assign cursor_wdata.addr = addr_q;
  assign cursor_wdata.left = left_q;
  assign done_valid_o = (state_q == StWrite) && !walk_req_q;
  assign done_tag_o = req_q.tag;

  // The cut compare is registered. The request only shrinks while it runs, so a
  // stale yes stays right. It starts over for each notice and each new request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_fit_q <= 1'b0;
    end else begin
      cut_fit_q <= cut_i && (state_q != StLoad) && (req_left_q <= cut_left_i);
    end
  end

  // UPPER ADDRESS
  // The address above the 256-byte line is incremented in three parts.
  localparam int unsigned AddrSplit = 32;
  localparam int unsigned AddrTop = 48;

  logic [      AddrSplit-1:8] addr_mid_next_q;  // middle part plus one
  logic                       addr_mid_full_q;  // middle part all ones
  logic [AddrTop-1:AddrSplit] addr_high_next_q;  // upper part plus one
  logic                       addr_high_full_q;  // upper part all ones
  logic [AddrWidth-1:AddrTop] addr_top_next_q;  // top part plus one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      req_q            <= '0;
      fresh_hit_q      <= 1'b0;
      index_q          <= '0;
      end_q            <= '0;
      addr_q           <= '0;
      left_q           <= '0;
      req_left_q       <= '0;
      walk_left_q      <= '0;
      defer_q          <= '0;
      walk_q           <= 1'b0;
      walk_on_q        <= 1'b0;
      silent_q         <= 1'b0;
      first_q          <= 1'b0;
      len_q            <= '0;
      carry_q          <= 1'b0;
      addr_mid_next_q  <= '0;
      addr_mid_full_q  <= 1'b0;
      addr_high_next_q <= '0;
      addr_high_full_q <= 1'b0;
      addr_top_next_q  <= '0;
      drop_q           <= 1'b0;
      entry_err_q      <= 1'b0;
      walk_req_q       <= 1'b0;
      progress_q       <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (load_fire) begin
            req_q       <= load_req;
            walk_req_q  <= walk_start;
            fresh_hit_q <= fresh_q[TagIdxWidth'(load_req.tag)];
            state_q     <= StLoad;
          end
        end
        StLoad: begin
          progress_q  <= 1'b0;
          req_left_q  <= req_q.length;
          walk_left_q <= '0;
          walk_on_q   <= 1'b0;
          defer_q     <= '0;
          first_q     <= 1'b1;
          entry_err_q <= 1'b0;
          if (RespBuf && req_q.resp) begin
            addr_q   <= resp_addr;
            left_q   <= LenWidth'(resp_len);
            index_q  <= '0;
            end_q    <= '0;
            silent_q <= 1'b1;
          end else if (fresh_hit_q) begin
            addr_q   <= '0;
            left_q   <= '0;
            index_q  <= list_idx_t'(static_rdata.list_start);
            end_q    <= static_rdata.list_end;
            silent_q <= 1'b0;
          end else begin
            addr_q      <= cursor_rdata.addr;
            left_q      <= cursor_rdata.left;
            index_q     <= cursor_rdata.index;
            end_q       <= static_rdata.list_end;
            silent_q    <= 1'b0;
            walk_left_q <= LenWidth'(cursor_rdata.skip);
            walk_on_q   <= cursor_rdata.skip != '0;
          end
          state_q <= StRun;
        end
        StRun: begin
          if (walking && tag_dead) begin
            walk_left_q <= '0;
            walk_on_q   <= 1'b0;
          end else if (run_cut) begin
            defer_q    <= req_left_q;
            req_left_q <= '0;
          end else if (need == '0) begin
            state_q <= StWrite;
          end else if (!tag_dead && past_end && !silent_q && !entry_err_q) begin
            state_q <= StError;
          end else if (walk_yield) begin
            defer_q     <= walk_left_q;
            walk_left_q <= '0;
            walk_on_q   <= 1'b0;
            state_q     <= StWrite;
          end else if (run_drop || run_chunk || run_walk) begin
            len_q <= run_drop ? drop_len : chunk_len;
            drop_q <= run_drop;
            walk_q <= run_walk;
            carry_q <= low_sum[8];
            addr_mid_next_q <= addr_q[AddrSplit-1:8] + 1'b1;
            addr_mid_full_q <= &addr_q[AddrSplit-1:8];
            addr_high_next_q <= addr_q[AddrTop-1:AddrSplit] + 1'b1;
            addr_high_full_q <= &addr_q[AddrTop-1:AddrSplit];
            addr_top_next_q <= addr_q[AddrWidth-1:AddrTop] + 1'b1;
            if (run_chunk || run_walk) begin
              addr_q[7:0] <= low_sum[7:0];
            end
            if (!run_walk) begin
              first_q <= 1'b0;
            end
            progress_q <= 1'b1;
            state_q <= StUpdate;
          end else if (entry_fire) begin
            progress_q <= 1'b1;
            state_q    <= StEntry;
          end
        end
        StUpdate: begin
          if (walk_q) begin
            walk_left_q <= walk_left_q - LenWidth'(len_q);
            walk_on_q   <= walk_left_q != LenWidth'(len_q);
          end else begin
            req_left_q <= req_left_q - LenWidth'(len_q);
          end
          if (!drop_q) begin
            left_q <= left_q - LenWidth'(len_q);
            if (carry_q) begin
              addr_q[AddrSplit-1:8] <= addr_mid_next_q;
            end
            if (carry_q && addr_mid_full_q) begin
              addr_q[AddrTop-1:AddrSplit] <= addr_high_next_q;
            end
            if (carry_q && addr_mid_full_q && addr_high_full_q) begin
              addr_q[AddrWidth-1:AddrTop] <= addr_top_next_q;
            end
          end
          state_q <= StRun;
        end
        StEntry: begin
          addr_q  <= ent_data_i.addr;
          left_q  <= ent_data_i.len;
          index_q <= index_q + 1'b1;
          if (entry_zero) begin
            state_q <= StError;
          end else if (last_of_group) begin
            state_q <= StRelease;
          end else begin
            state_q <= StRun;
          end
        end
        StRelease: begin
          if (rel_ready_i) begin
            state_q <= StRun;
          end
        end
        StError: begin
          if (err_ready_i) begin
            entry_err_q <= 1'b1;
            state_q     <= StRun;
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

  // BACKGROUND WALK
  // Bytes that a cut request never received are passed over by the tag's next
  // request. A tag whose list would otherwise never be walked there gets a walk
  // of its own, so a list fault under the missing bytes is still reported. The
  // tag stays busy until the walk ends.
  if (RespBuf) begin : gen_walk
    logic [    NumTags-1:0] pending_q;
    logic [TagIdxWidth-1:0] scan_q;
    logic                   hit_q;
    logic [TagIdxWidth-1:0] hit_tag_q;
    logic [            1:0] starve_q;
    logic                   clear_write;
    logic                   clear_alloc;
    logic                   hit_cleared;
    logic                   scan_cleared;

    // A pending bit mirrors a nonzero skip in the cursor table.
    assign clear_write = cursor_wr && (defer_q == '0);
    assign clear_alloc = alloc_valid_i;
    assign hit_cleared = (clear_write && TagIdxWidth'(req_q.tag) == hit_tag_q)
                       || (clear_alloc && TagIdxWidth'(alloc_i.tag) == hit_tag_q);
    assign scan_cleared = (clear_write && TagIdxWidth'(req_q.tag) == scan_q)
                        || (clear_alloc && TagIdxWidth'(alloc_i.tag) == scan_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
      end else begin
        if (cursor_wr) begin
          pending_q[TagIdxWidth'(req_q.tag)] <= defer_q != '0;
        end
        if (clear_alloc) begin
          pending_q[TagIdxWidth'(alloc_i.tag)] <= 1'b0;
        end
      end
    end

    // One tag is looked at per cycle, and a hit is held until its walk starts.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scan_q    <= '0;
        hit_q     <= 1'b0;
        hit_tag_q <= '0;
        starve_q  <= '0;
      end else begin
        if (!hit_q || walk_start || hit_cleared) begin
          hit_q     <= pending_q[scan_q] && !scan_cleared;
          hit_tag_q <= scan_q;
          scan_q    <= (32'(scan_q) == NumTags - 1) ? '0 : scan_q + 1'b1;
        end
        if (!hit_q || walk_start) begin
          starve_q <= '0;
        end else if (req_valid_i && req_ready_o && starve_q != 2'd3) begin
          starve_q <= starve_q + 1'b1;
        end
      end
    end

    assign walk_hit     = hit_q;
    assign walk_tag     = tag_t'(hit_tag_q);
    assign walk_starved = starve_q == 2'd3;
    assign walk_o       = pending_q;
  end else begin : gen_no_walk
    assign walk_hit     = 1'b0;
    assign walk_tag     = '0;
    assign walk_starved = 1'b0;
    assign walk_o       = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); chunk_stable_a :
  assert property (chunk_valid_o && !chunk_ready_i |=> chunk_valid_o && $stable(chunk_o));
  chunk_nonzero_a :
  assert property (chunk_valid_o |-> chunk_o.len != '0 && chunk_o.len <= 9'd256);
  chunk_in_line_a :
  assert property (chunk_valid_o && !chunk_o.drop
                   |-> 32'(chunk_o.addr[7:0]) + 32'(chunk_o.len) <= 256);
  rel_stable_a :
  assert property (rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(rel_tag_o));
  no_chunk_and_entry_a :
  assert property (!(entry_fire && (run_drop || run_chunk || run_walk)));
  walk_flag_a :
  assert property (walk_on_q == (walk_left_q != '0));
  one_step_a :
  assert property ($onehot0({run_drop, run_chunk, run_walk, run_cut}));
  walk_quiet_a :
  assert property (walk_req_q && state_q != StIdle |-> !run_chunk && !run_drop && !run_cut);
  walk_yield_quiet_a :
  assert property (walk_yield |-> !ent_req_o && !run_walk);
  walk_or_request_a :
  assert property (!(walk_start && req_valid_i && req_ready_o));
`endif

endmodule
