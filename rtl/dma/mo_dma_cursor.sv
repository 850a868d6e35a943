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
    logic [15:0] list_count;
    logic [1:0] list_start;  // first entry inside the first 64-byte line
    logic [RespWidth-1:0] resp;
  } static_t;

  typedef struct packed {
    logic [SkipWidth-1:0] skip;    // bytes to pass over before the next request
    list_idx_t            index;
    logic                 at_end;  // index at or past the list end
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

  assign static_wdata.list_count = alloc_i.list_count;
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
  logic                      fresh_hit;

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
  // The flag is set a cycle after the allocation, to keep the allocation tag off
  // the 256-way decode, and a table write in that cycle wins. The flag is read in
  // StLoad, a cycle after the request was taken, so every load still sees the
  // allocations before its own request, as the table read does.
  logic fresh_set_q;
  logic [TagIdxWidth-1:0] fresh_set_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_set_q     <= 1'b0;
      fresh_set_tag_q <= '0;
      fresh_q         <= '1;
    end else begin
      fresh_set_q     <= alloc_valid_i;
      fresh_set_tag_q <= TagIdxWidth'(alloc_i.tag);
      if (fresh_set_q) begin
        fresh_q[fresh_set_tag_q] <= 1'b1;
      end
      if (cursor_wr) begin
        fresh_q[TagIdxWidth'(req_q.tag)] <= 1'b0;
      end
    end
  end

  // WORKING CURSOR
  // Each byte count carries registered flags for zero and for more than one
  // 256-byte line, so the chunk step never compares a whole count.
  typedef struct packed {
    logic [LenWidth-1:9] high_less;  // bits above the low nine, minus one
    logic                high_zero;
    logic                high_one;
  } split_t;

  typedef struct packed {
    len_t bytes;
    logic zero;
    logic big;    // more than 256 bytes
  } count_t;

  function automatic split_t split_of(logic [LenWidth-1:9] high);
    split_t split;
    split.high_less = high - 1'b1;
    split.high_zero = high == '0;
    split.high_one  = high == (LenWidth - 9)'(1);
    return split;
  endfunction

  function automatic count_t count_of(len_t value);
    count_t count;
    count.bytes = value;
    count.zero  = value == '0;
    count.big   = (value[LenWidth-1:9] != '0) || (value[8] && (value[7:0] != '0));
    return count;
  endfunction

  // Only the low nine bits are subtracted here. The borrow picks the upper
  // part or its decrement, which was formed a cycle earlier.
  function automatic count_t count_less(len_t value, split_t split, chunk_len_t amount);
    count_t       count;
    logic   [9:0] low;
    logic         borrow;
    low         = {1'b0, value[8:0]} - {1'b0, amount};
    borrow      = low[9];
    count.bytes = {borrow ? split.high_less : value[LenWidth-1:9], low[8:0]};
    count.zero  = (low[8:0] == '0) && (borrow ? split.high_one : split.high_zero);
    count.big   = (borrow ? !split.high_one : !split.high_zero) || (low[8] && (low[7:0] != '0));
    return count;
  endfunction

  list_idx_t        index_q;
  list_idx_t        end_q;
  logic             at_end_q;  // index_q at or past end_q
  list_idx_t        index_next_q;
  list_idx_t        list_end;
  addr_t            addr_q;
  len_t             left_q;  // bytes left in the current entry
  logic             left_zero_q;
  logic             left_big_q;
  len_t             req_left_q;  // bytes left in the request
  logic             req_zero_q;
  logic             req_big_q;
  len_t             walk_left_q;  // bytes still to pass over, kept while walk_on_q
  logic             walk_on_q;  // a pass-over is under way
  logic             walk_big_q;
  // The Data Out table keeps a placeholder bit of it, because those requests are never cut.
  // verilator lint_off UNUSEDSIGNAL
  len_t             defer_q;  // bytes of a cut request to pass over next time
  // verilator lint_on UNUSEDSIGNAL
  logic             deferred_q;  // defer_q holds bytes left by a cut or a yield
  logic             cut_fit_q;  // no more than the missing bytes are left
  logic             silent_q;  // bytes past the response buffer are dropped without error
  logic             first_q;
  logic             entry_err_q;
  logic             walk_req_q;  // the request is a background walk
  logic             progress_q;  // the walk has stepped since it was loaded
  // Copies of the request tag for the lookups, each a 256-way tree. The keep
  // stops synthesis from joining them with req_q.
  (* keep *)
  tag_t             dead_tag_q;
  (* keep *)
  tag_t             resp_tag_q;
  (* keep *)
  tag_t             group_tag_q;
  (* keep *)
  tag_t             fresh_tag_q;

  // Step results, used in StUpdate alone
  chunk_len_t       len_q;
  logic             walk_step_q;
  logic             req_step_q;
  logic             left_step_q;
  logic             carry_q;
  split_t           left_split_q;
  split_t           req_split_q;
  split_t           walk_split_q;
  count_t           left_next;
  count_t           req_next;
  count_t           walk_next;

  logic             tag_dead;
  logic             past_end;
  logic             group_ready;
  logic             need_zero;
  logic             list_fault;  // data beyond the last entry
  logic       [8:0] line_room;
  chunk_len_t       entry_cap;
  chunk_len_t       req_cap;
  chunk_len_t       chunk_len;
  chunk_len_t       drop_len;
  logic             drop_ok;  // a drop goes once the chunk register is free
  logic             chunk_ok;  // a chunk goes once the chunk register is free
  logic             run_drop;
  logic             run_chunk;
  logic             run_walk;
  logic             run_cut;
  logic             walking;
  logic             out_free;
  logic       [8:0] low_sum;
  logic             group_wait;
  logic             walk_stepped;
  logic             walk_yield;

  // Flags of loaded counts
  count_t           resp_count;
  count_t           table_count;
  count_t           skip_count;
  count_t           length_count;
  count_t           entry_count;

  assign resp_count = count_of(LenWidth'(resp_len));
  assign table_count = count_of(cursor_rdata.left);
  assign skip_count = count_of(LenWidth'(cursor_rdata.skip));
  assign length_count = count_of(req_q.length);
  assign list_end = list_idx_t'(static_rdata.list_start) + list_idx_t'(static_rdata.list_count);
  assign entry_count = count_of(ent_data_i.len);

  // A cut request leaves its unsent bytes to the tag's next request, which passes
  // over them first. The receive stream then never waits for a long list walk.
  assign walking = RespBuf && walk_on_q;
  assign need_zero = !walking && req_zero_q;
  assign tag_dead = (RespBuf && req_q.resp) ? resp_dead_i[TagIdxWidth'(resp_tag_q)]
                                             : dead_i[TagIdxWidth'(dead_tag_q)];
  assign past_end = left_zero_q && at_end_q;
  assign list_fault = !tag_dead && past_end && !silent_q && !entry_err_q;

  assign fresh_hit = fresh_q[TagIdxWidth'(fresh_tag_q)];
  assign group_ready = group_valid_i[TagIdxWidth'(group_tag_q)][index_q[2]];

  // A background walk hands the cursor back to a waiting request once it has
  // stepped, or at once while its entries are still being read. The entry read
  // and the walk step are masked by the first case only, because the second
  // excludes both, which keeps the group lookup off the entry read.
  assign group_wait = left_zero_q && !past_end && !group_ready;
  assign walk_stepped = (state_q == StRun) && walk_req_q && walking && !tag_dead && req_valid_i
                      && progress_q;
  assign walk_yield   = walk_stepped
                      || ((state_q == StRun) && walk_req_q && walking && !tag_dead && req_valid_i
                          && group_wait);

  // Chunk length is the least of line room, entry left and request left, all
  // capped at 256 so the compares stay nine bits wide. The candidate sums are
  // formed beside the compares, so the low address add does not wait for them.
  logic       [8:0] entry_sum;
  logic       [8:0] req_sum;
  logic             entry_in_line;
  logic             req_in_line;
  logic             req_in_entry;
  logic             pick_req;
  logic             pick_entry;
  logic             req_to_line;  // the request ends inside or at the end of the line
  logic             req_to_entry;  // the request ends inside or at the end of the entry
  logic             chunk_last;
  chunk_len_t       walk_cap;
  chunk_len_t       plain_cap;

  assign line_room     = 9'd256 - {1'b0, addr_q[7:0]};
  assign entry_cap     = left_big_q ? 9'd256 : left_q[8:0];
  assign walk_cap      = walk_big_q ? 9'd256 : walk_left_q[8:0];
  assign plain_cap     = req_big_q ? 9'd256 : req_left_q[8:0];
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

  // The last chunk is found from the operands of the pick rather than by
  // comparing the request count with the picked length.
  assign req_to_line  = req_in_line || (req_sum[7:0] == '0);
  assign req_to_entry = !(entry_cap < req_cap);
  assign chunk_last   = !req_big_q && (run_drop || (req_to_line && req_to_entry));

  // CHUNK OUTPUT
  logic   chunk_valid_q;
  chunk_t chunk_q;

  assign out_free = !chunk_valid_q || chunk_ready_i;
  assign run_cut = (state_q == StRun) && cut_i && cut_fit_q && !walking && !req_zero_q;
  assign run_walk = (state_q == StRun) && walking && !tag_dead && !walk_stepped && !left_zero_q;
  assign drop_ok   = (state_q == StRun) && !walking && !run_cut && !req_zero_q
                   && (tag_dead || (past_end && (silent_q || entry_err_q)));
  assign chunk_ok  = (state_q == StRun) && !walking && !run_cut && !req_zero_q
                   && !tag_dead && !left_zero_q;
  assign run_drop = drop_ok && out_free;
  assign run_chunk = chunk_ok && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (out_free) begin
      chunk_valid_q <= run_drop || run_chunk;
    end
  end

  // The chunk register is loaded whenever it is free in StRun, and the dead
  // flag only steers its length and kind. Its enable then stays off the tag lookup.
  always_ff @(posedge clk_i) begin
    if ((state_q == StRun) && out_free) begin
      chunk_q.tag   <= req_q.tag;
      chunk_q.addr  <= addr_q;
      chunk_q.len   <= run_drop ? drop_len : chunk_len;
      chunk_q.drop  <= run_drop;
      chunk_q.first <= first_q;
      chunk_q.last  <= chunk_last;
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

  assign ent_req_o     = (state_q == StRun) && !need_zero && !tag_dead && !run_cut
                       && !walk_stepped && left_zero_q && !past_end && group_ready;
  assign ent_addr_o = {TagIdxWidth'(req_q.tag), index_q[SlotIdxWidth-1:0]};
  assign entry_fire = ent_req_o && ent_gnt_i;
  assign entry_zero = entry_count.zero;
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
  assign cursor_wdata.skip = deferred_q ? SkipWidth'(defer_q) : '0;
  assign cursor_wdata.index = index_q;
  assign cursor_wdata.at_end = at_end_q;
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

  // RUN SUCCESSOR
  // The next state is formed for a held and for a free chunk register, and the
  // late chunk ready only picks one. A chunk or a drop excludes every earlier case.
  state_e run_held_next;
  state_e run_free_next;

  always_comb begin
    run_held_next = StRun;
    if ((walking && tag_dead) || run_cut) begin
      run_held_next = StRun;
    end else if (need_zero) begin
      run_held_next = StWrite;
    end else if (list_fault) begin
      run_held_next = StError;
    end else if (walk_yield) begin
      run_held_next = StWrite;
    end else if (run_walk) begin
      run_held_next = StUpdate;
    end else if (entry_fire) begin
      run_held_next = StEntry;
    end
  end

  assign run_free_next = (drop_ok || chunk_ok) ? StUpdate : run_held_next;

  // STEP PRECOMPUTE
  // These are loaded every cycle and read only in StUpdate or StEntry, which
  // always follow the StRun cycle that formed them.
  localparam int unsigned AddrSplit = 32;
  localparam int unsigned AddrTop = 48;

  logic [                7:0] addr_low_q;
  logic [      AddrSplit-1:8] addr_mid_next_q;  // middle part plus one
  logic                       addr_mid_full_q;  // middle part all ones
  logic [AddrTop-1:AddrSplit] addr_high_next_q;  // upper part plus one
  logic                       addr_high_full_q;  // upper part all ones
  logic [AddrWidth-1:AddrTop] addr_top_next_q;  // top part plus one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q            <= '0;
      walk_step_q      <= 1'b0;
      req_step_q       <= 1'b0;
      left_step_q      <= 1'b0;
      carry_q          <= 1'b0;
      left_split_q     <= '0;
      req_split_q      <= '0;
      walk_split_q     <= '0;
      index_next_q     <= '0;
      addr_low_q       <= '0;
      addr_mid_next_q  <= '0;
      addr_mid_full_q  <= 1'b0;
      addr_high_next_q <= '0;
      addr_high_full_q <= 1'b0;
      addr_top_next_q  <= '0;
    end else begin
      len_q            <= run_drop ? drop_len : chunk_len;
      walk_step_q      <= run_walk;
      req_step_q       <= run_drop || run_chunk;
      left_step_q      <= run_chunk || run_walk;
      carry_q          <= low_sum[8] && (run_chunk || run_walk);
      left_split_q     <= split_of(left_q[LenWidth-1:9]);
      req_split_q      <= split_of(req_left_q[LenWidth-1:9]);
      walk_split_q     <= split_of(walk_left_q[LenWidth-1:9]);
      index_next_q     <= index_q + 1'b1;
      addr_low_q       <= low_sum[7:0];
      addr_mid_next_q  <= addr_q[AddrSplit-1:8] + 1'b1;
      addr_mid_full_q  <= &addr_q[AddrSplit-1:8];
      addr_high_next_q <= addr_q[AddrTop-1:AddrSplit] + 1'b1;
      addr_high_full_q <= &addr_q[AddrTop-1:AddrSplit];
      addr_top_next_q  <= addr_q[AddrWidth-1:AddrTop] + 1'b1;
    end
  end

  assign left_next = count_less(left_q, left_split_q, len_q);
  assign req_next  = count_less(req_left_q, req_split_q, len_q);
  assign walk_next = count_less(walk_left_q, walk_split_q, len_q);

  // SEQUENCER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      req_q       <= '0;
      dead_tag_q  <= '0;
      resp_tag_q  <= '0;
      group_tag_q <= '0;
      fresh_tag_q <= '0;
      index_q     <= '0;
      end_q       <= '0;
      at_end_q    <= 1'b1;
      addr_q      <= '0;
      left_q      <= '0;
      left_zero_q <= 1'b1;
      left_big_q  <= 1'b0;
      req_left_q  <= '0;
      req_zero_q  <= 1'b1;
      req_big_q   <= 1'b0;
      walk_left_q <= '0;
      walk_on_q   <= 1'b0;
      walk_big_q  <= 1'b0;
      defer_q     <= '0;
      deferred_q  <= 1'b0;
      silent_q    <= 1'b0;
      first_q     <= 1'b0;
      entry_err_q <= 1'b0;
      walk_req_q  <= 1'b0;
      progress_q  <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (load_fire) begin
            req_q       <= load_req;
            dead_tag_q  <= load_req.tag;
            resp_tag_q  <= load_req.tag;
            group_tag_q <= load_req.tag;
            walk_req_q  <= walk_start;
            fresh_tag_q <= load_req.tag;
            state_q     <= StLoad;
          end
        end
        StLoad: begin
          progress_q  <= 1'b0;
          req_left_q  <= length_count.bytes;
          req_zero_q  <= length_count.zero;
          req_big_q   <= length_count.big;
          walk_left_q <= '0;
          walk_on_q   <= 1'b0;
          walk_big_q  <= 1'b0;
          deferred_q  <= 1'b0;
          first_q     <= 1'b1;
          entry_err_q <= 1'b0;
          if (RespBuf && req_q.resp) begin
            addr_q      <= resp_addr;
            left_q      <= resp_count.bytes;
            left_zero_q <= resp_count.zero;
            left_big_q  <= resp_count.big;
            index_q     <= '0;
            end_q       <= '0;
            at_end_q    <= 1'b1;
            silent_q    <= 1'b1;
          end else if (fresh_hit) begin
            addr_q      <= '0;
            left_q      <= '0;
            left_zero_q <= 1'b1;
            left_big_q  <= 1'b0;
            index_q     <= list_idx_t'(static_rdata.list_start);
            end_q       <= list_end;
            at_end_q    <= static_rdata.list_count == '0;
            silent_q    <= 1'b0;
          end else begin
            addr_q      <= cursor_rdata.addr;
            left_q      <= table_count.bytes;
            left_zero_q <= table_count.zero;
            left_big_q  <= table_count.big;
            index_q     <= cursor_rdata.index;
            end_q       <= list_end;
            at_end_q    <= cursor_rdata.at_end;
            silent_q    <= 1'b0;
            walk_left_q <= skip_count.bytes;
            walk_on_q   <= !skip_count.zero;
            walk_big_q  <= skip_count.big;
          end
          state_q <= StRun;
        end
        StRun: begin
          // A cut or a yield keeps the first count it sees, and the flag
          // alone marks it. The dead flag then stays off this wide enable.
          if (!deferred_q) begin
            defer_q <= walking ? walk_left_q : req_left_q;
          end
          state_q <= out_free ? run_free_next : run_held_next;
          if (walking && tag_dead) begin
            walk_on_q <= 1'b0;
          end else if (run_cut) begin
            deferred_q <= 1'b1;
            req_left_q <= '0;
            req_zero_q <= 1'b1;
            req_big_q  <= 1'b0;
          end else if (walk_yield && !list_fault) begin
            deferred_q <= 1'b1;
            walk_on_q  <= 1'b0;
          end else if (run_drop || run_chunk || run_walk) begin
            if (!run_walk) begin
              first_q <= 1'b0;
            end
            progress_q <= 1'b1;
          end else if (entry_fire) begin
            progress_q <= 1'b1;
          end
        end
        StUpdate: begin
          state_q <= StRun;
        end
        StEntry: begin
          addr_q      <= ent_data_i.addr;
          left_q      <= entry_count.bytes;
          left_zero_q <= entry_count.zero;
          left_big_q  <= entry_count.big;
          index_q     <= index_next_q;
          at_end_q    <= index_next_q >= end_q;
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

      // Chunk step, one cycle after the pick. The step flags are set only then.
      if (walk_step_q) begin
        walk_left_q <= walk_next.bytes;
        walk_on_q   <= !walk_next.zero;
        walk_big_q  <= walk_next.big;
      end
      if (req_step_q) begin
        req_left_q <= req_next.bytes;
        req_zero_q <= req_next.zero;
        req_big_q  <= req_next.big;
      end
      if (left_step_q) begin
        addr_q[7:0] <= addr_low_q;
        left_q      <= left_next.bytes;
        left_zero_q <= left_next.zero;
        left_big_q  <= left_next.big;
      end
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
    assign clear_write = cursor_wr && !deferred_q;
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
          pending_q[TagIdxWidth'(req_q.tag)] <= deferred_q;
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
  at_end_a :
  assert property (state_q inside {StRun, StUpdate, StEntry, StRelease, StError, StWrite}
                   |-> at_end_q == (index_q >= end_q));
  walk_flag_a :
  assert property (walk_on_q |-> walk_left_q != '0);
  walk_big_a :
  assert property (walk_on_q |-> walk_big_q == (walk_left_q > 32'd256));
  left_flags_a :
  assert property (left_zero_q == (left_q == '0) && left_big_q == (left_q > 32'd256));
  req_flags_a :
  assert property (req_zero_q == (req_left_q == '0) && req_big_q == (req_left_q > 32'd256));
  deferred_nonzero_a :
  assert property (deferred_q |-> defer_q != '0);
  chunk_last_a :
  assert property (run_drop || run_chunk
                   |-> chunk_last == (req_left_q == LenWidth'(run_drop ? drop_len : chunk_len)));
  step_update_a :
  assert property (run_drop || run_chunk || run_walk |=> state_q == StUpdate);
  step_no_borrow_a :
  assert property ((left_step_q |-> left_q >= LenWidth'(len_q))
                   and (req_step_q |-> req_left_q >= LenWidth'(len_q))
                   and (walk_step_q |-> walk_left_q >= LenWidth'(len_q)));
  tag_copies_a :
  assert property (state_q != StIdle
                   |-> dead_tag_q == req_q.tag && resp_tag_q == req_q.tag
                       && group_tag_q == req_q.tag && fresh_tag_q == req_q.tag);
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
