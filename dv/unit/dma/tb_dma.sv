// Unit testbench of the scatter-gather DMA with its own AXI memory and scatter list model.
module tb_dma;

  import mo_pkg::*;

`ifdef SMALL_CFG
  localparam mo_cfg_t Cfg = MoSmallCfg;
`else
  localparam mo_cfg_t Cfg = MoDefaultCfg;
`endif
  localparam int unsigned NumTags = Cfg.NumTags;

  // Fault kinds of a generated command
  localparam int FaultNone = 0;
  localparam int FaultShortList = 1;
  localparam int FaultZeroEntry = 2;
  localparam int FaultDataAxi = 3;
  localparam int FaultListAxi = 4;
  localparam int FaultDesc = 5;

  // Memory regions
  localparam longint unsigned DescBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned CplBase = 64'h0000_0002_0000_0000;
  localparam longint unsigned ListBase = 64'h0000_0003_0000_0000;
  localparam longint unsigned DataBase = 64'h0000_0010_0000_0000;
  localparam longint unsigned RespBase = 64'h0000_0020_0000_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int epoch = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  axi_req_t                      axi_req;
  axi_rsp_t                      axi_rsp;
  logic                          alloc_valid;
  logic                          alloc_ready;
  alloc_t                        alloc;
  logic                          desc_req_valid;
  logic                          desc_req_ready;
  desc_rd_req_t                  desc_req;
  logic                          desc_rsp_valid;
  desc_rd_rsp_t                  desc_rsp;
  logic                          go_valid;
  logic                          go_ready;
  tag_t                          go_tag;
  logic                          din_hdr_valid;
  logic                          din_hdr_ready;
  din_hdr_t                      din_hdr;
  logic                          din_beat_valid;
  logic                          din_beat_ready;
  link_beat_t                    din_beat;
  logic                          dout_rd_valid;
  logic                          dout_rd_ready;
  dout_rd_req_t                  dout_rd;
  logic                          dout_data_valid;
  dout_rd_data_t                 dout_data;
  logic                          cpl_valid;
  logic                          cpl_ready;
  cpl_wr_req_t                   cpl_req;
  logic                          cpl_ack_valid;
  logic                          cpl_ack_err;
  logic            [NumTags-1:0] busy;
  logic            [NumTags-1:0] answered;
  logic            [NumTags-1:0] grant_held;
  logic                          tag_err_valid;
  tag_err_t                      tag_err;
  logic                          err_valid;
  err_ev_t                       err_ev;

  logic                          alloc_want;

  // Answered tags whose busy bit has been seen low, and the list of each probe tag
  bit                            drained         [NumTags];
  longint unsigned               list_base       [int];
  longint unsigned               list_end        [int];

  // The top level hands the fired handshake to every table.
  assign alloc_valid = alloc_want && alloc_ready;

  mo_dma #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .alloc_valid_i      (alloc_valid),
      .alloc_ready_o      (alloc_ready),
      .alloc_i            (alloc),
      .fatal_i            (1'b0),
      .desc_rd_req_valid_i(desc_req_valid),
      .desc_rd_req_ready_o(desc_req_ready),
      .desc_rd_req_i      (desc_req),
      .desc_rd_rsp_valid_o(desc_rsp_valid),
      .desc_rd_rsp_o      (desc_rsp),
      .cmd_go_valid_o     (go_valid),
      .cmd_go_ready_i     (go_ready),
      .cmd_go_tag_o       (go_tag),
      .din_hdr_valid_i    (din_hdr_valid),
      .din_hdr_ready_o    (din_hdr_ready),
      .din_hdr_i          (din_hdr),
      .din_beat_valid_i   (din_beat_valid),
      .din_beat_ready_o   (din_beat_ready),
      .din_beat_i         (din_beat),
      .dout_rd_valid_i    (dout_rd_valid),
      .dout_rd_ready_o    (dout_rd_ready),
      .dout_rd_i          (dout_rd),
      .dout_data_valid_o  (dout_data_valid),
      .dout_data_o        (dout_data),
      .cpl_wr_valid_i     (cpl_valid),
      .cpl_wr_ready_o     (cpl_ready),
      .cpl_wr_i           (cpl_req),
      .cpl_ack_valid_o    (cpl_ack_valid),
      .cpl_ack_err_o      (cpl_ack_err),
      .answered_i         (answered),
      .grant_held_i       (grant_held),
      .qry_open_i         ('0),
      .qry_open_tag_i     ('0),
      .busy_o             (busy),
      .tag_err_valid_o    (tag_err_valid),
      .tag_err_o          (tag_err),
      .err_valid_o        (err_valid),
      .err_o              (err_ev)
  );

  // SETTINGS
  int lat_min = 20;
  int lat_max = 200;
  int ready_pct = 80;  // AR, AW and W ready probability
  int interleave = 1;  // R beats of different IDs interleave
  int din_gap_pct = 10;  // idle cycles between Data In beats
  int cut_pct = 0;  // Data In packets that end before their declared length
  int go_ready_pct = 70;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [%0d] %s", cycle, msg);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // MEMORY MODEL
  bit [7:0] mem         [longint unsigned];
  bit [7:0] expect_mem  [longint unsigned];  // bytes the DMA may write, with their value
  bit       rd_err_line [longint unsigned];
  bit       wr_err_line [longint unsigned];
  bit       retired_line[longint unsigned];  // list lines of finished commands
  int       owner_tag   [longint unsigned];
  int       owner_offset[longint unsigned];
  int       dbg_fd = 0;

  function automatic bit [7:0] pattern(longint unsigned addr);
    return addr[7:0] ^ addr[15:8] ^ (addr[23:16] * 8'd3) ^ addr[35:28] ^ 8'h5a;
  endfunction

  function automatic bit [7:0] mem_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : pattern(addr);
  endfunction

  function automatic logic [127:0] mem_line(longint unsigned addr);
    logic [127:0] line;
    for (int i = 0; i < 16; i++) line[8*i+:8] = mem_byte((addr & ~64'hf) + longint'(i));
    return line;
  endfunction

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint unsigned due;
  } rd_txn_t;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
  } aw_txn_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_txn_t;

  typedef struct {
    int              id;
    logic [1:0]      resp;
    longint unsigned due;
  } b_txn_t;

  rd_txn_t rd_q                   [$];
  aw_txn_t aw_q                   [$];
  w_txn_t  w_q                    [$];
  b_txn_t  b_q                    [$];
  int      rd_outstanding = 0;
  int      wr_outstanding = 0;
  int      max_rd_outstanding = 0;
  int      max_wr_outstanding = 0;

  function automatic int latency();
    return (lat_min == lat_max) ? lat_min : $urandom_range(lat_max, lat_min);
  endfunction

  // AR and R
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      rd_outstanding = 0;
      axi_rsp.ar_ready <= 1'b0;
      axi_rsp.r_valid  <= 1'b0;
      axi_rsp.r        <= '0;
    end else begin
      // request
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic rd_txn_t t;
        t.id   = int'(axi_req.ar.id);
        t.addr = axi_req.ar.addr;
        t.len  = int'(axi_req.ar.len);
        t.beat = 0;
        t.due  = cycle + longint'(latency());
        if (axi_req.ar.size != 3'd4 || axi_req.ar.burst != 2'b01) fail("AR size or burst");
        if (axi_req.ar.len > 8'd15) fail("AR longer than 16 beats");
        if ((axi_req.ar.addr & 64'hfff) + 16 * (longint'(axi_req.ar.len) + 1) > 4096)
          fail($sformatf("AR crosses 4 KiB at %h len %0d", axi_req.ar.addr, axi_req.ar.len));
        foreach (rd_q[i]) if (rd_q[i].id == t.id) fail("read ID reused while outstanding");
        foreach (list_base[g]) begin
          if (answered[g] && drained[g] && t.addr + 16 * (t.len + 1) > list_base[g]
              && t.addr < list_end[g])
            fail($sformatf("list read at %h for answered tag %0d after its busy fell", t.addr, g));
        end
        for (int i = 0; i <= t.len; i++) begin
          if (retired_line.exists((t.addr & ~64'hf) + 16 * i))
            fail($sformatf("list read at %h after its command finished", t.addr));
        end
        rd_q.push_back(t);
        rd_outstanding++;
        if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
      end
      axi_rsp.ar_ready <= ($urandom_range(99) < ready_pct);

      // beat
      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        automatic int pick[$];
        axi_rsp.r_valid <= 1'b0;
        foreach (rd_q[i]) begin
          automatic bit older = 0;
          for (int j = 0; j < i; j++) if (rd_q[j].id == rd_q[i].id) older = 1;
          if (!older && rd_q[i].due <= cycle) pick.push_back(i);
        end
        if (pick.size() != 0) begin
          automatic int k = interleave ? pick[$urandom_range(pick.size()-1)] : pick[0];
          automatic longint unsigned line = (rd_q[k].addr & ~64'hf) + 16 * rd_q[k].beat;
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id    <= 4'(rd_q[k].id);
          axi_rsp.r.data  <= mem_line(line);
          axi_rsp.r.resp  <= rd_err_line.exists(line) ? 2'b10 : 2'b00;
          axi_rsp.r.last  <= rd_q[k].beat == rd_q[k].len;
          if (rd_q[k].beat == rd_q[k].len) begin
            rd_q.delete(k);
            rd_outstanding--;
          end else begin
            rd_q[k].beat++;
          end
        end
      end
    end
  end

  // AW, W and B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      wr_outstanding = 0;
      axi_rsp.aw_ready <= 1'b0;
      axi_rsp.w_ready  <= 1'b0;
      axi_rsp.b_valid  <= 1'b0;
      axi_rsp.b        <= '0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        automatic aw_txn_t t;
        t.id   = int'(axi_req.aw.id);
        t.addr = axi_req.aw.addr;
        t.len  = int'(axi_req.aw.len);
        if (axi_req.aw.size != 3'd4 || axi_req.aw.burst != 2'b01) fail("AW size or burst");
        if ((axi_req.aw.addr & 64'hfff) + 16 * (longint'(axi_req.aw.len) + 1) > 4096)
          fail($sformatf("AW crosses 4 KiB at %h", axi_req.aw.addr));
        aw_q.push_back(t);
        wr_outstanding++;
        if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
        if (wr_outstanding > 16) fail("more than 16 writes outstanding");
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        automatic w_txn_t w;
        w.data = axi_req.w.data;
        w.strb = axi_req.w.strb;
        w.last = axi_req.w.last;
        w_q.push_back(w);
      end
      axi_rsp.aw_ready <= ($urandom_range(99) < ready_pct);
      axi_rsp.w_ready  <= ($urandom_range(99) < ready_pct);

      // Complete a burst once all its beats are in.
      if (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
        automatic aw_txn_t t = aw_q.pop_front();
        automatic bit bad = 0;
        automatic b_txn_t b;
        for (int i = 0; i <= t.len; i++) begin
          if (w_q[i].last != (i == t.len)) fail("W last misplaced");
          if (wr_err_line.exists(t.addr + 16 * i)) bad = 1;
        end
        for (int i = 0; i <= t.len; i++) begin
          automatic w_txn_t w = w_q.pop_front();
          for (int j = 0; j < 16; j++) begin
            if (w.strb[j] && !bad) begin
              automatic longint unsigned a = t.addr + 16 * i + j;
              if (!expect_mem.exists(a)) begin
                fail($sformatf("stray write at %h", a));
              end else if (expect_mem[a] != w.data[8*j+:8]) begin
                fail($sformatf(
                     "write at %h is %h, expected %h (tag %0d offset %0d)",
                     a,
                     w.data[8*j+:8],
                     expect_mem[a],
                     owner_tag.exists(
                         a
                     ) ? owner_tag[a] : -1,
                     owner_offset.exists(
                         a
                     ) ? owner_offset[a] : -1
                     ));
              end
              mem[a] = w.data[8*j+:8];
            end
          end
        end
        b.id   = t.id;
        b.resp = bad ? 2'b10 : 2'b00;
        b.due  = cycle + longint'(latency());
        b_q.push_back(b);
      end

      if (!axi_rsp.b_valid || axi_req.b_ready) begin
        automatic int pick[$];
        axi_rsp.b_valid <= 1'b0;
        foreach (b_q[i]) begin
          automatic bit older = 0;
          for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1;
          if (!older && b_q[i].due <= cycle) pick.push_back(i);
        end
        if (pick.size() != 0) begin
          automatic int k = pick[$urandom_range(pick.size()-1)];
          axi_rsp.b_valid <= 1'b1;
          axi_rsp.b.id    <= 4'(b_q[k].id);
          axi_rsp.b.resp  <= b_q[k].resp;
          b_q.delete(k);
          wr_outstanding--;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dbg_fd != 0 && rst_n) begin
      if (din_hdr_valid && din_hdr_ready)
        $fwrite(
            dbg_fd,
            "%0d HDR tag %0d kind %0d off %0d len %0d\n",
            cycle,
            din_hdr.tag,
            din_hdr.kind,
            din_hdr.offset,
            din_hdr.length
        );
      if (dut.din_chunk_valid && dut.din_chunk_ready)
        $fwrite(
            dbg_fd,
            "%0d CHUNK tag %0d addr %h len %0d drop %0d first %0d last %0d\n",
            cycle,
            dut.din_chunk.tag,
            dut.din_chunk.addr,
            dut.din_chunk.len,
            dut.din_chunk.drop,
            dut.din_chunk.first,
            dut.din_chunk.last
        );
      if (dout_rd_valid && dout_rd_ready)
        $fwrite(
            dbg_fd,
            "%0d DREQ tag %0d off %0d len %0d\n",
            cycle,
            dout_rd.tag,
            dout_rd.offset,
            dout_rd.length
        );
      if (dut.dout_chunk_valid && dut.dout_chunk_ready)
        $fwrite(
            dbg_fd,
            "%0d DCHUNK tag %0d addr %h len %0d drop %0d first %0d last %0d\n",
            cycle,
            dut.dout_chunk.tag,
            dut.dout_chunk.addr,
            dut.dout_chunk.len,
            dut.dout_chunk.drop,
            dut.dout_chunk.first,
            dut.dout_chunk.last
        );
      if (dut.din_creq_valid && dut.din_creq_ready)
        $fwrite(
            dbg_fd,
            "%0d CREQ tag %0d len %0d resp %0d\n",
            cycle,
            dut.din_creq.tag,
            dut.din_creq.length,
            dut.din_creq.resp
        );
    end
  end

  // Nothing is offered or taken on AXI while reset is asserted.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready
          || axi_req.b_ready)
        fail("AXI active during reset");
    end
  end

  // ANSWERS AND GRANTS
  // Tags are answered from answer_q, and an allocation clears the flag as
  // recovery does. Once an answered tag has shown busy low, its busy bit must
  // stay low and no list read may start for it.
  int                 answer_q  [$];
  logic [NumTags-1:0] busy_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q.delete();
      answered  <= '0;
      busy_prev <= '0;
      foreach (drained[t]) drained[t] = 0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (answered[t] && busy[t] && !busy_prev[t])
          fail($sformatf("busy of answered tag %0d rose", t));
        drained[t] = answered[t] && (drained[t] || !busy[t]);
      end
      busy_prev <= busy;
      foreach (answer_q[i]) answered[answer_q[i]] <= 1'b1;
      answer_q.delete();
      if (alloc_valid) answered[alloc.tag] <= 1'b0;
    end
  end

  // SCATTER MODEL
  class cmd_t;
    int tag;
    int dir;  // 0 none, 1 read, 2 write
    int fault;
    int length;
    longint unsigned list_addr;
    longint unsigned entry_addr[$];
    int entry_len[$];
    longint unsigned resp_addr;
    int resp_len;
    longint unsigned host[];  // host address per offset, or all ones when unmapped
    int first_bad;  // first offset that must fail, or length
    int err_base;  // tag errors counted before the command
  endclass

  localparam longint unsigned Unmapped = 64'hffff_ffff_ffff_ffff;

  longint unsigned list_next = ListBase;
  longint unsigned data_next = DataBase;
  longint unsigned resp_next = RespBase;
  longint unsigned cpl_next = CplBase;

  // Byte-level map of the transfer, walked entry by entry in transfer order.
  function automatic void build_map(input cmd_t c);
    int off = 0;
    c.host = new[c.length];
    foreach (c.host[i]) c.host[i] = Unmapped;
    foreach (c.entry_len[e]) begin
      if (c.entry_len[e] == 0) break;
      for (int i = 0; i < c.entry_len[e] && off < c.length; i++) begin
        c.host[off] = c.entry_addr[e] + longint'(i);
        off++;
      end
      if (off >= c.length) break;
    end
    c.first_bad = c.length;
    for (int i = 0; i < c.length; i++) begin
      if (c.host[i] == Unmapped) begin
        c.first_bad = i;
        break;
      end
    end
  endfunction

  function automatic int pick_entry_len(int style);
    case (style)
      0: return $urandom_range(64, 1);
      1: return $urandom_range(1200, 100);
      2: return 512;
      3: return 4096;
      5: return 64;
      default: return $urandom_range(9000, 1);
    endcase
  endfunction

  // Places the list and entries in memory for a new command.
  function automatic void make_cmd(input cmd_t c, input int tag, input int dir, input int length,
                                   input int fault, input int style);
    int total = 0;
    int zero_at;
    c.tag = tag;
    c.dir = dir;
    c.fault = fault;
    c.length = length;
    c.entry_addr.delete();
    c.entry_len.delete();
    if (length != 0) begin
      int goal = (fault == FaultShortList) ? $urandom_range(length - 1, 0) : length;
      while (total < goal || c.entry_len.size() == 0) begin
        int l = pick_entry_len(style);
        longint unsigned a;
        // Odd alignments, and sometimes an entry that starts just before a 4 KiB line
        if (style >= 2) a = ((data_next + 4095) & ~64'hfff) + 64'd1 + 64'($urandom_range(14) * 2);
        else if ($urandom_range(3) == 0) a = ((data_next + 4095) & ~64'hfff) - $urandom_range(40);
        else a = data_next + $urandom_range(300);
        data_next = a + l + 64;
        c.entry_addr.push_back(a);
        c.entry_len.push_back(l);
        total += l;
        if (fault == FaultShortList && total >= goal) break;
      end
      if (fault == FaultShortList && total >= length) begin
        int last;
        last = c.entry_len.size() - 1;
        c.entry_len[last] = c.entry_len[last] - (total - length + 1);
        if (c.entry_len[last] <= 0) begin
          c.entry_addr.pop_back();
          c.entry_len.pop_back();
        end
      end
      if (fault == FaultZeroEntry) begin
        zero_at = $urandom_range(c.entry_len.size() - 1);
        c.entry_len[zero_at] = 0;
      end
      // Spare entries past the data are allowed and must be ignored.
      if (fault == FaultNone && $urandom_range(3) == 0) begin
        c.entry_addr.push_back(data_next);
        c.entry_len.push_back(100);
        data_next += 200;
      end
      if (c.entry_len.size() == 0) begin
        c.entry_addr.push_back(data_next);
        c.entry_len.push_back(0);
      end
    end

    // The list starts at any 16-byte line, sometimes just below a 4 KiB line.
    if ($urandom_range(3) == 0)
      list_next = ((list_next + 4095) & ~64'hfff) - 16 * $urandom_range(3, 1);
    else list_next = list_next + 16 * $urandom_range(7);
    c.list_addr = list_next;
    foreach (c.entry_len[e]) begin
      longint unsigned la = c.list_addr + 16 * e;
      for (int i = 0; i < 8; i++) mem[la+i] = c.entry_addr[e][8*i+:8];
      for (int i = 0; i < 4; i++) mem[la+8+i] = 8'(c.entry_len[e] >> (8 * i));
      for (int i = 0; i < 4; i++) mem[la+12+i] = 8'hee;
    end
    list_next = c.list_addr + 16 * c.entry_len.size() + 64;

    if (fault == FaultListAxi) rd_err_line[c.list_addr] = 1;

    c.resp_addr = resp_next + $urandom_range(15);
    c.resp_len  = $urandom_range(3) == 0 ? 0 : $urandom_range(96, 1);
    resp_next += 256;

    build_map(c);

    if (fault == FaultDataAxi && length != 0) begin
      int at = $urandom_range(length - 1);
      if (dir == 1) wr_err_line[c.host[at]&~64'hf] = 1;
      else rd_err_line[c.host[at]&~64'hf] = 1;
    end
  endfunction

  // Offset of the first byte whose read fails, in transfer order
  function automatic int first_read_fail(input cmd_t c);
    if (c.fault == FaultListAxi) return 0;
    for (int i = 0; i < c.length; i++) begin
      if (c.host[i] == Unmapped) return i;
      if (rd_err_line.exists(c.host[i] & ~64'hf)) return i;
    end
    return c.length;
  endfunction

  // TAG EVENTS
  int              go_count     [NumTags];
  int              hdr_count    [NumTags];
  int              tag_err_count[NumTags];
  err_code_e       tag_err_code [NumTags];
  longint unsigned tag_err_cycle[NumTags];
  bit              tag_live     [NumTags];
  int              free_tags    [      $];

  always @(posedge clk) begin
    if (rst_n) begin
      if (go_valid && go_ready) begin
        if (!tag_live[go_tag]) fail($sformatf("cmd_go for tag %0d that is not live", go_tag));
        go_count[go_tag]++;
      end
      if (din_hdr_valid && din_hdr_ready) hdr_count[din_hdr.tag]++;
      if (tag_err_valid) begin
        tag_err_count[tag_err.tag]++;
        tag_err_code[tag_err.tag]  = tag_err.code;
        tag_err_cycle[tag_err.tag] = cycle;
        if (!err_valid || err_ev.tag != tag_err.tag || err_ev.code != tag_err.code
            || !err_ev.tag_valid)
          fail("error log event does not match tag error");
      end else if (err_valid) begin
        fail("error log event without tag error");
      end
    end
  end

  always @(posedge clk) go_ready <= rst_n && ($urandom_range(99) < go_ready_pct);

  // ALLOCATION DRIVER
  alloc_t alloc_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q.delete();
      alloc_want <= 1'b0;
    end else begin
      if (alloc_valid) void'(alloc_q.pop_front());
      alloc_want <= 1'b0;
      if (alloc_q.size() != 0) begin
        alloc_want <= 1'b1;
        alloc <= alloc_q[0];
      end
    end
  end

  // DATA IN DRIVER
  din_hdr_t hdr_q[$];
  link_beat_t beat_q[$];
  longint unsigned din_valid_cycles = 0;
  longint unsigned din_stall_cycles = 0;
  bit measure = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q.delete();
      beat_q.delete();
      din_hdr_valid  <= 1'b0;
      din_beat_valid <= 1'b0;
    end else begin
      if (din_hdr_valid && din_hdr_ready) void'(hdr_q.pop_front());
      if (din_beat_valid && din_beat_ready) void'(beat_q.pop_front());
      if (measure && din_beat_valid) begin
        din_valid_cycles++;
        if (!din_beat_ready) din_stall_cycles++;
      end
      if (!din_hdr_valid || din_hdr_ready) begin
        din_hdr_valid <= hdr_q.size() != 0;
        if (hdr_q.size() != 0) din_hdr <= hdr_q[0];
      end
      if (!din_beat_valid || din_beat_ready) begin
        automatic bit go = beat_q.size() != 0 && $urandom_range(99) >= din_gap_pct;
        din_beat_valid <= go;
        if (go) din_beat <= beat_q[0];
      end
    end
  end

  // Queues one Data In or response buffer packet, and records the bytes it must write.
  // A packet cut short carries only its first sent bytes (whole beats), and the
  // bytes past them must stay as they were.
  task automatic send_din(input int tag, input din_kind_e kind, input int offset, input int length,
                          input cmd_t c, input bit write_ok, input int sent = -1);
    din_hdr_t h;
    bit [7:0] bytes[];
    int carried;
    carried = (sent < 0 || sent > length) ? length : sent;
    h.kind = kind;
    h.tag = tag_t'(tag);
    h.offset = len_t'(offset);
    h.length = len_t'(length);
    bytes = new[length];
    foreach (bytes[i]) bytes[i] = 8'($urandom);
    for (int i = 0; i < length; i++) begin
      longint unsigned a;
      if (kind == DinRespBuf) a = (i < c.resp_len) ? c.resp_addr + i : Unmapped;
      else a = c.host[offset+i];
      if (write_ok && a != Unmapped && i < carried
          && !(kind == DinData && offset + i >= c.first_bad)) begin
        if (expect_mem.exists(a)) fail($sformatf("testbench reuses address %h", a));
        expect_mem[a] = bytes[i];
        owner_tag[a] = c.tag;
        owner_offset[a] = offset + i;
      end
    end
    if (dbg_fd != 0) begin
      $fwrite(dbg_fd, "%0d pkt tag %0d kind %0d off %0d len %0d fault %0d first_bad %0d:", cycle,
              tag, kind, offset, length, c.fault, c.first_bad);
      foreach (bytes[i]) $fwrite(dbg_fd, " %h", bytes[i]);
      $fwrite(dbg_fd, "\n");
    end
    hdr_q.push_back(h);
    for (int b = 0; b < (carried + 7) / 8; b++) begin
      link_beat_t beat;
      beat.data = '0;
      beat.keep = '0;
      for (int j = 0; j < 8 && 8 * b + j < carried; j++) begin
        beat.data[8*j+:8] = bytes[8*b+j];
        beat.keep[j] = 1'b1;
      end
      beat.last = (b == (carried + 7) / 8 - 1);
      beat_q.push_back(beat);
    end
  endtask

  // DATA OUT DRIVER AND CHECKER
  class dout_exp_t;
    int                    tag;
    int                    length;
    bit              [7:0] bytes                                               [];
    int                    err_from;  // byte index where err starts, or length
    int                    err_base;  // tag errors seen before the request
    longint unsigned       issued;
  endclass

  dout_rd_req_t    dout_req_q        [      $];
  dout_exp_t       dout_pend_q       [      $];
  dout_exp_t       dout_exp_q        [      $];
  int              dout_done         [NumTags];
  int              dout_pos = 0;
  bit              dout_in_err = 0;
  longint unsigned dout_bytes = 0;
  longint unsigned dout_first_lat    [      $];
  longint unsigned dout_req_open = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dout_req_q.delete();
      dout_pend_q.delete();
      dout_exp_q.delete();
      dout_pos = 0;
      dout_in_err = 0;
      dout_rd_valid <= 1'b0;
    end else begin
      if (dout_rd_valid && dout_rd_ready) begin
        automatic dout_exp_t e = dout_pend_q.pop_front();
        void'(dout_req_q.pop_front());
        e.issued = cycle;
        dout_exp_q.push_back(e);
      end
      if (!dout_rd_valid || dout_rd_ready) begin
        dout_rd_valid <= dout_req_q.size() != 0;
        if (dout_req_q.size() != 0) dout_rd <= dout_req_q[0];
      end

      if (dout_data_valid) begin
        if (dout_exp_q.size() == 0) begin
          fail("Data Out beat without request");
        end else begin
          automatic int left = dout_exp_q[0].length - dout_pos;
          automatic int nb = left < 16 ? left : 16;
          automatic
          bit
          want_err = dout_exp_q[0].err_from < dout_exp_q[0].length
                                   && dout_pos >= (dout_exp_q[0].err_from & ~15);
          if (dout_pos == 0 && measure) dout_first_lat.push_back(cycle - dout_exp_q[0].issued);
          if (int'(dout_data.nbytes) != nb)
            fail($sformatf("Data Out nbytes %0d, expected %0d", dout_data.nbytes, nb));
          if (dbg_fd != 0)
            $fwrite(
                dbg_fd,
                "%0d DOUT tag %0d pos %0d of %0d nbytes %0d last %0d err %0d\n",
                cycle,
                dout_exp_q[0].tag,
                dout_pos,
                dout_exp_q[0].length,
                dout_data.nbytes,
                dout_data.last,
                dout_data.err
            );
          if (dout_data.last != (left <= 16)) fail("Data Out last misplaced");
          if (dout_in_err && !dout_data.err) fail("Data Out error cleared inside a request");
          if (dout_data.err != want_err) begin
            fail($sformatf(
                 "Data Out err %0d, expected %0d, tag %0d at byte %0d",
                 dout_data.err,
                 want_err,
                 dout_exp_q[0].tag,
                 dout_pos
                 ));
          end
          if (dout_data.err && tag_err_count[dout_exp_q[0].tag] == dout_exp_q[0].err_base) begin
            fail("Data Out error beat before the tag error");
          end
          for (int j = 0; j < nb; j++) begin
            automatic bit [7:0] want = dout_data.err ? 8'h00 : dout_exp_q[0].bytes[dout_pos+j];
            if (dout_data.data[8*j+:8] != want) begin
              fail($sformatf(
                   "Data Out byte %0d of tag %0d is %h, expected %h",
                   dout_pos + j,
                   dout_exp_q[0].tag,
                   dout_data.data[8*j+:8],
                   want
                   ));
              break;
            end
          end
          dout_in_err = dout_data.err;
          dout_pos += nb;
          dout_bytes += nb;
          if (dout_pos >= dout_exp_q[0].length) begin
            dout_done[dout_exp_q[0].tag]++;
            void'(dout_exp_q.pop_front());
            dout_pos = 0;
            dout_in_err = 0;
          end
        end
      end
    end
  end

  task automatic send_dout(input cmd_t c, input int offset, input int length, input int err_from);
    dout_rd_req_t r;
    dout_exp_t e = new;
    r.tag = tag_t'(c.tag);
    r.offset = len_t'(offset);
    r.length = len_t'(length);
    e.tag = c.tag;
    e.length = length;
    e.bytes = new[length];
    for (int i = 0; i < length; i++)
      e.bytes[i] = (c.host[offset+i] == Unmapped) ? 8'h00 : mem_byte(c.host[offset+i]);
    e.err_from = err_from;
    e.err_base = c.err_base;
    dout_req_q.push_back(r);
    dout_pend_q.push_back(e);
  endtask

  // DESCRIPTOR READS
  typedef struct {
    longint unsigned addr;
    int              next_beat;
  } desc_exp_t;

  desc_exp_t       desc_slot            [8];
  bit              desc_busy            [8];
  int              desc_sent = 0;
  int              desc_done = 0;
  int              desc_target = 0;
  longint unsigned desc_next = DescBase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (desc_busy[i]) desc_busy[i] = 0;
      desc_req_valid <= 1'b0;
    end else begin
      if (desc_rsp_valid) begin
        automatic int s = int'(desc_rsp.slot);
        automatic longint unsigned line = desc_slot[s].addr + 16 * desc_slot[s].next_beat;
        if (!desc_busy[s]) fail("descriptor beat for an idle slot");
        if (int'(desc_rsp.beat) != desc_slot[s].next_beat) fail("descriptor beat out of order");
        if (desc_rsp.data != mem_line(line)) fail("descriptor data mismatch");
        if (desc_rsp.err != rd_err_line.exists(line)) fail("descriptor err mismatch");
        desc_slot[s].next_beat++;
        if (desc_slot[s].next_beat == 4) begin
          desc_busy[s] = 0;
          desc_done++;
        end
      end
      if (desc_req_valid && desc_req_ready) begin
        desc_busy[desc_req.slot] = 1;
        desc_slot[desc_req.slot].addr = desc_req.addr;
        desc_slot[desc_req.slot].next_beat = 0;
        desc_sent++;
      end
      if (!desc_req_valid || desc_req_ready) begin
        automatic int s = $urandom_range(7);
        desc_req_valid <= 1'b0;
        if (desc_sent < desc_target
            && !desc_busy[s] && !(desc_req_valid && int'(desc_req.slot) == s)
            && $urandom_range(
                9
            ) == 0) begin
          desc_req_valid <= 1'b1;
          desc_req.slot  <= 3'(s);
          desc_req.addr  <= desc_next;
          if ($urandom_range(15) == 0) rd_err_line[desc_next+16*$urandom_range(3)] = 1;
          desc_next += 64 * $urandom_range(4, 1);
        end
      end
    end
  end

  // COMPLETION WRITES
  typedef struct {
    longint unsigned addr;
    logic [127:0]    data;
    bit              err;
  } cpl_exp_t;

  cpl_exp_t cpl_exp_q      [$];
  int       cpl_sent = 0;
  int       cpl_done = 0;
  int       cpl_target = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_exp_q.delete();
      cpl_valid <= 1'b0;
    end else begin
      if (cpl_ack_valid) begin
        if (cpl_exp_q.size() == 0) begin
          fail("completion acknowledgement without write");
        end else begin
          automatic cpl_exp_t e = cpl_exp_q.pop_front();
          if (cpl_ack_err != e.err) fail("completion acknowledgement err mismatch");
          if (!e.err && mem_line(e.addr) != e.data) fail("completion entry not in memory");
          cpl_done++;
        end
      end
      if (cpl_valid && cpl_ready) cpl_sent++;
      if (!cpl_valid || cpl_ready) begin
        cpl_valid <= 1'b0;
        if (cpl_sent < cpl_target && $urandom_range(7) == 0) begin
          automatic cpl_exp_t e;
          e.addr = cpl_next;
          e.data = {$urandom, $urandom, $urandom, $urandom};
          e.err  = $urandom_range(9) == 0;
          if (e.err) wr_err_line[e.addr] = 1;
          for (int i = 0; i < 16; i++) expect_mem[e.addr+i] = e.data[8*i+:8];
          cpl_exp_q.push_back(e);
          cpl_valid    <= 1'b1;
          cpl_req.addr <= e.addr;
          cpl_req.data <= e.data;
          cpl_next += 16 * $urandom_range(3, 1);
        end
      end
    end
  end

  // COMMAND THREADS
  int cmds_done = 0;
  int cmds_checked = 0;
  int cmds_target = 0;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits for a condition unless a reset starts a new epoch; returns 0 on reset.
  `define WAIT_OR_QUIT(cond) \
    while (!(cond)) begin \
      @(posedge clk); \
      if (epoch != my_epoch) return; \
    end

  task automatic run_command(input int tag, input int dir, input int length, input int fault,
                             input int style, input int max_pkt, input bit with_resp);
    cmd_t c = new;
    alloc_t a;
    int my_epoch = epoch;
    int hdrs = hdr_count[tag];
    int go_before = go_count[tag];
    int douts = dout_done[tag];
    int sent_hdrs = 0;
    int sent_douts = 0;
    int err_before = tag_err_count[tag];
    bit expect_err;
    bit maybe_err = 0;
    bit exact;
    err_code_e want_code;

    make_cmd(c, tag, dir, length, fault, style);
    c.err_base = err_before;
    a = '0;
    a.tag = tag_t'(tag);
    a.kind = DescScsi;
    a.dir = dir_e'(dir);
    a.exp_len = len_t'(length);
    a.list_addr = c.list_addr;
    a.list_count = 16'(c.entry_len.size());
    a.resp_addr = c.resp_addr;
    a.resp_len = 16'(c.resp_len);
    a.error = (fault == FaultDesc) ? ErrDescList : ErrNone;
    if (length == 0) a.list_count = '0;
    tag_live[tag] = 1;
    alloc_q.push_back(a);

    // A failed descriptor never gets cmd_go.
    if (fault == FaultDesc) begin
      wait_cycles(300);
      if (epoch != my_epoch) return;
      if (go_count[tag] != go_before) fail($sformatf("cmd_go for failed descriptor, tag %0d", tag));
      `WAIT_OR_QUIT(!busy[tag])
      tag_live[tag] = 0;
      free_tags.push_back(tag);
      cmds_done++;
      return;
    end

    `WAIT_OR_QUIT(go_count[tag] != go_before)
    if (go_count[tag] != go_before + 1) fail("more than one cmd_go");

    expect_err = fault != FaultNone && length != 0
               && !(fault == FaultShortList && c.first_bad >= length)
               && !(fault == FaultZeroEntry && c.first_bad >= length);
    exact = !(fault == FaultDataAxi && dir == 1);
    want_code = (fault == FaultDataAxi) ? ErrAxiData
              : (fault == FaultListAxi) ? ErrAxiList : ErrListEntry;

    if (dir == 1) begin
      int off = 0;
      while (off < length) begin
        int n = $urandom_range(max_pkt, 1);
        int sent = -1;
        if (n > length - off) n = length - off;
        if (n > 8 && $urandom_range(99) < cut_pct) sent = 8 * $urandom_range((n - 1) / 8, 1);
        // A write fault may lie in bytes that never came, and is then never met.
        if (sent >= 0 && fault == FaultDataAxi) maybe_err = 1;
        send_din(tag, DinData, off, n, c, fault != FaultListAxi, sent);
        sent_hdrs++;
        off += n;
        if ($urandom_range(3) == 0) begin
          wait_cycles($urandom_range(20));
          if (epoch != my_epoch) return;
        end
      end
    end else if (dir == 2) begin
      int off = 0;
      int fail_at = first_read_fail(c);
      while (off < length) begin
        int n = $urandom_range(max_pkt, 1);
        if (n > length - off) n = length - off;
        // Limit the bytes in flight like the RTT engine's buffer does.
        `WAIT_OR_QUIT(dout_done[tag] + 4 > douts + sent_douts)
        send_dout(c, off, n, (fail_at >= off) ? fail_at - off : 0);
        sent_douts++;
        off += n;
        // After a failed read the grant engine stops asking for this tag.
        if (fail_at < off) break;
      end
      `WAIT_OR_QUIT(dout_done[tag] == douts + sent_douts)
    end

    // Response buffer write, dropped on a tag with an AXI error and kept after a
    // scatter list fault. Where an AXI fault may have fallen in bytes that never
    // came, the write follows whether it was met.
    if (with_resp) begin
      `WAIT_OR_QUIT(hdr_count[tag] == hdrs + sent_hdrs)
      `WAIT_OR_QUIT(!busy[tag])
      send_din(tag, DinRespBuf, 0, $urandom_range(80, 32), c,
               !expect_err || fault == FaultShortList || fault == FaultZeroEntry
               || ((maybe_err || (fault == FaultDataAxi && dir == 2))
                   && tag_err_count[tag] == err_before));
      sent_hdrs++;
    end

    `WAIT_OR_QUIT(hdr_count[tag] == hdrs + sent_hdrs)
    @(posedge clk);
    if (epoch != my_epoch) return;
    `WAIT_OR_QUIT(!busy[tag])

    // No list read of the tag is left once busy falls.
    foreach (rd_q[i]) begin
      if (rd_q[i].addr + 16 * rd_q[i].len >= c.list_addr
          && rd_q[i].addr < c.list_addr + 16 * c.entry_len.size()) begin
        fail($sformatf("tag %0d list read at %h outstanding when busy fell", tag, rd_q[i].addr));
      end
    end
    foreach (c.entry_len[e]) retired_line[c.list_addr+16*e] = 1;

    // Every write of the tag has landed by the time busy falls.
    if (exact) begin
      if (dir == 1 && fault != FaultListAxi) begin
        for (int i = 0; i < length && i < c.first_bad; i++) begin
          if (!expect_mem.exists(c.host[i])) continue;  // past a cut
          if (mem_byte(c.host[i]) != expect_mem[c.host[i]]) begin
            fail($sformatf("tag %0d offset %0d not written when busy fell", tag, i));
            break;
          end
        end
      end
    end

    if (expect_err && maybe_err && tag_err_count[tag] == err_before) begin
      // no error, the faulty bytes were cut
    end else if (expect_err) begin
      if (tag_err_count[tag] != err_before + 1) begin
        fail($sformatf("tag %0d: %0d tag errors, expected one", tag, tag_err_count[tag] - err_before
             ));
      end else if (tag_err_code[tag] != want_code) begin
        fail($sformatf("tag %0d: error code %h, expected %h", tag, tag_err_code[tag], want_code));
      end
    end else if (tag_err_count[tag] != err_before) begin
      fail($sformatf("tag %0d: unexpected tag error %h", tag, tag_err_code[tag]));
    end
    cmds_checked++;
    tag_live[tag] = 0;
    free_tags.push_back(tag);
    cmds_done++;
  endtask

  // A pool of tags and a stream of commands using them.
  task automatic traffic(input int ncmds, input int nthreads, input int style, input int max_len,
                         input int max_pkt, input int fault_pct);
    int my_epoch = epoch;
    int started = 0;
    for (int t = 0; t < nthreads; t++) begin
      fork
        begin
          while (started < ncmds && epoch == my_epoch) begin
            int tag;
            int dir;
            int fault;
            int length;
            started++;
            while (free_tags.size() == 0 && epoch == my_epoch) @(posedge clk);
            if (epoch != my_epoch) break;
            free_tags.shuffle();
            tag = free_tags.pop_front();
            dir = $urandom_range(9) == 0 ? 0 : $urandom_range(2, 1);
            length = (dir == 0) ? 0 : $urandom_range(max_len, 1);
            fault = FaultNone;
            if ($urandom_range(99) < fault_pct) fault = $urandom_range(FaultDesc, FaultShortList);
            if (dir == 0 && fault != FaultDesc) fault = FaultNone;
            run_command(tag, dir, length, fault, style, max_pkt, $urandom_range(2) == 0);
          end
        end
      join_none
    end
  endtask

  // Fails once nothing has finished for a long stretch.
  task automatic quiesce(int limit);
    int n = 0;
    int progress = -1;
    while (n < limit && (cmds_done < cmds_target || desc_done < desc_target
                         || cpl_done < cpl_target)) begin
      @(posedge clk);
      if (cmds_done + desc_done + cpl_done + int'(dout_bytes >> 4) != progress) begin
        progress = cmds_done + desc_done + cpl_done + int'(dout_bytes >> 4);
        n = 0;
      end
      n++;
    end
    if (n >= limit) begin
      fail($sformatf(
           "traffic did not finish: %0d of %0d commands, %0d of %0d descriptors, %0d of %0d entries",
           cmds_done,
           cmds_target,
           desc_done,
           desc_target,
           cpl_done,
           cpl_target
           ));
    end
  endtask

  task automatic reset_dut(int cycles);
    epoch++;
    if (rst_n) @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    for (int t = 0; t < NumTags; t++) begin
      tag_live[t] = 0;
    end
    free_tags.delete();
    for (int t = 0; t < NumTags; t++) free_tags.push_back(t);
    cmds_done = 0;
    cmds_target = 0;
    desc_sent = 0;
    desc_done = 0;
    desc_target = 0;
    cpl_sent = 0;
    cpl_done = 0;
    cpl_target = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // PHASES
  task automatic random_phase(string name, int ncmds, int nthreads, int style, int max_len,
                              int max_pkt, int fault_pct);
    int start_checked = cmds_checked;
    cmds_target += ncmds;
    desc_target += ncmds / 4;
    cpl_target += ncmds / 2;
    traffic(ncmds, nthreads, style, max_len, max_pkt, fault_pct);
    quiesce(50_000);
    $display("[%0d] %s: %0d commands checked, reads outstanding up to %0d, writes up to %0d",
             cycle, name, cmds_checked - start_checked, max_rd_outstanding, max_wr_outstanding);
  endtask

  task automatic perf_reads(string name, int ntags, int style, real limit_pct);
    lat_min = 150;
    lat_max = 150;
    ready_pct = 100;
    interleave = 0;
    din_gap_pct = 0;
    din_valid_cycles = 0;
    din_stall_cycles = 0;
    measure = 1;
    cmds_target += ntags;
    for (int t = 0; t < ntags; t++) begin
      int tag = free_tags.pop_front();
      fork
        run_command(tag, 1, 65536, FaultNone, style, 32768, 1'b0);
      join_none
    end
    quiesce(50_000);
    measure = 0;
    begin
      real pct = 100.0 * real'(din_stall_cycles) / real'(din_valid_cycles);
      $display("[%0d] %s: receive ready low on %0d of %0d valid cycles (%.2f%%, limit %.1f%%)",
               cycle, name, din_stall_cycles, din_valid_cycles, pct, limit_pct);
      if (pct > limit_pct) fail($sformatf("%s: stall %.2f%% above %.1f%%", name, pct, limit_pct));
    end
  endtask

  task automatic perf_writes(string name, int ntags, int seg);
    longint unsigned start;
    longint unsigned bytes_start;
    lat_min = 150;
    lat_max = 150;
    ready_pct = 100;
    interleave = 0;
    measure = 1;
    dout_first_lat.delete();
    cmds_target += ntags;
    start = cycle;
    bytes_start = dout_bytes;
    for (int t = 0; t < ntags; t++) begin
      int tag = free_tags.pop_front();
      fork
        run_command(tag, 2, 65536, FaultNone, 3, seg, 1'b0);
      join_none
    end
    quiesce(50_000);
    measure = 0;
    begin
      real rate = real'(dout_bytes - bytes_start) / real'(cycle - start);
      longint unsigned best = 64'hffff;
      foreach (dout_first_lat[i]) if (dout_first_lat[i] < best) best = dout_first_lat[i];
      $display(
          "[%0d] %s: %.2f bytes per cycle on Data Out (link needs 8), first beat %0d cycles after the request with %0d cycles memory latency",
          cycle, name, rate, best, lat_min);
    end
  endtask

  task automatic latency_probe();
    cmd_t c = new;
    alloc_t a;
    int tag;
    int go_before;
    int done_before;
    longint unsigned t0;
    lat_min = 150;
    lat_max = 150;
    ready_pct = 100;
    interleave = 0;
    tag = free_tags.pop_front();
    go_before = go_count[tag];
    make_cmd(c, tag, 2, 8192, FaultNone, 3);
    c.err_base = tag_err_count[tag];
    a = '0;
    a.tag = tag_t'(tag);
    a.dir = DirWrite;
    a.exp_len = 8192;
    a.list_addr = c.list_addr;
    a.list_count = 16'(c.entry_len.size());
    tag_live[tag] = 1;
    alloc_q.push_back(a);
    while (go_count[tag] == go_before || busy[tag]) @(posedge clk);
    wait_cycles(20);
    measure = 1;
    dout_first_lat.delete();
    done_before = dout_done[tag];
    send_dout(c, 0, 4096, 4096);
    while (dout_done[tag] == done_before) @(posedge clk);
    measure = 0;
    $display(
        "[%0d] Data Out request to first beat: %0d cycles with %0d cycles memory latency (%0d beyond)",
        cycle, dout_first_lat[0], lat_min, dout_first_lat[0] - lat_min);
    if (dout_first_lat[0] - lat_min > 24) fail("Data Out first beat latency over budget");
    send_dout(c, 4096, 4096, 4096);
    while (dout_done[tag] < done_before + 2 || busy[tag]) @(posedge clk);
    tag_live[tag] = 0;
    free_tags.push_back(tag);
  endtask

  // Read A's first packet ends after one beat of 32 KiB, while read B's packets
  // follow. The stream may stall only for the burst in flight.
  task automatic cut_probe();
    cmd_t ca = new;
    cmd_t cb = new;
    alloc_t a;
    int tag_a;
    int tag_b;
    longint unsigned stall;
    int go_a;
    int go_b;
    lat_min = 150;
    lat_max = 150;
    ready_pct = 100;
    din_gap_pct = 0;
    tag_a = free_tags.pop_front();
    tag_b = free_tags.pop_front();
    go_a = go_count[tag_a];
    go_b = go_count[tag_b];
    make_cmd(ca, tag_a, 1, 65536, FaultNone, 1);
    make_cmd(cb, tag_b, 1, 131072, FaultNone, 1);
    a = '0;
    a.tag = tag_t'(tag_a);
    a.kind = DescScsi;
    a.dir = DirRead;
    a.exp_len = 65536;
    a.list_addr = ca.list_addr;
    a.list_count = 16'(ca.entry_len.size());
    tag_live[tag_a] = 1;
    alloc_q.push_back(a);
    a.tag = tag_t'(tag_b);
    a.exp_len = 131072;
    a.list_addr = cb.list_addr;
    a.list_count = 16'(cb.entry_len.size());
    tag_live[tag_b] = 1;
    alloc_q.push_back(a);
    while (go_count[tag_a] == go_a || go_count[tag_b] == go_b) @(posedge clk);
    send_din(tag_b, DinData, 0, 16384, cb, 1'b1);
    send_din(tag_a, DinData, 0, 32768, ca, 1'b1, 8);
    send_din(tag_b, DinData, 16384, 32768, cb, 1'b1);
    while (beat_q.size() > 4096) @(posedge clk);
    stall = 0;
    while (beat_q.size() != 0) begin
      @(posedge clk);
      if (din_beat_valid && !din_beat_ready) stall++;
    end
    $display("[%0d] cut probe: %0d stalled cycles from the cut to the next packet's end", cycle,
             stall);
    if (stall > 16) fail("receive stream held past the burst in flight after a cut");
    send_din(tag_b, DinData, 49152, 81920, cb, 1'b1);
    send_din(tag_a, DinData, 32768, 32768, ca, 1'b1);
    while (beat_q.size() != 0 || busy[tag_a] || busy[tag_b]) @(posedge clk);
    wait_cycles(20);
    for (int i = 0; i < 65536; i++) begin
      if (i >= 8 && i < 32768) begin
        if (mem_byte(ca.host[i]) != pattern(ca.host[i])) begin
          fail($sformatf("cut packet wrote offset %0d", i));
          break;
        end
      end else if (mem_byte(ca.host[i]) != expect_mem[ca.host[i]]) begin
        fail($sformatf("tag %0d offset %0d not written", tag_a, i));
        break;
      end
    end
    for (int i = 0; i < 131072; i++) begin
      if (mem_byte(cb.host[i]) != expect_mem[cb.host[i]]) begin
        fail($sformatf("tag %0d offset %0d not written", tag_b, i));
        break;
      end
    end
    tag_live[tag_a] = 0;
    tag_live[tag_b] = 0;
    free_tags.push_back(tag_a);
    free_tags.push_back(tag_b);
  endtask

  // A read's last packet is cut short above a list fault, so no later packet of
  // the tag passes over the missing bytes. The fault must still be reported, once
  // and before busy falls, while another read streams short packets.
  task automatic cut_list_probe();
    int tag_b;
    int done_before;
    tag_b = free_tags.pop_front();
    done_before = cmds_done;
    cmds_target += 1;
    din_gap_pct = 0;
    fork
      run_command(tag_b, 1, 131072, FaultNone, 1, 600, 1'b0);
    join_none
    for (int variant = 0; variant < 8; variant++) begin
      cmd_t c = new;
      alloc_t a;
      int tag;
      int go_before;
      int err_before;
      int hdrs;
      int fault;
      int length;
      int first_len;
      int pkts;
      tag = free_tags.pop_front();
      go_before = go_count[tag];
      err_before = tag_err_count[tag];
      hdrs = hdr_count[tag];
      fault = (variant % 2 == 0) ? FaultShortList : FaultZeroEntry;
      length = 2048 * (variant + 1);
      make_cmd(c, tag, 1, length, fault, variant / 4);
      while (c.first_bad < 16 || c.first_bad >= length) begin
        make_cmd(c, tag, 1, length, fault, variant / 4);
      end
      a = '0;
      a.tag = tag_t'(tag);
      a.kind = DescScsi;
      a.dir = DirRead;
      a.exp_len = len_t'(length);
      a.list_addr = c.list_addr;
      a.list_count = 16'(c.entry_len.size());
      tag_live[tag] = 1;
      alloc_q.push_back(a);
      while (go_count[tag] == go_before) @(posedge clk);

      // Variants 2, 3, 6 and 7 send a whole first packet below the fault.
      first_len = (variant % 4 >= 2) ? 8 * (c.first_bad / 16) : 0;
      pkts = 1;
      if (first_len != 0) begin
        send_din(tag, DinData, 0, first_len, c, 1'b1);
        pkts++;
      end
      send_din(tag, DinData, first_len, length - first_len, c, 1'b1, 8);
      while (hdr_count[tag] != hdrs + pkts) @(posedge clk);
      @(posedge clk);
      while (busy[tag]) @(posedge clk);

      if (tag_err_count[tag] != err_before + 1) begin
        fail($sformatf(
             "cut list probe %0d: tag %0d has %0d tag errors, expected one",
             variant,
             tag,
             tag_err_count[tag] - err_before
             ));
      end else if (tag_err_code[tag] != ErrListEntry) begin
        fail($sformatf(
             "cut list probe %0d: error code %h, expected %h",
             variant,
             tag_err_code[tag],
             ErrListEntry
             ));
      end
      for (int i = 0; i < first_len + 8; i++) begin
        if (mem_byte(c.host[i]) != expect_mem[c.host[i]]) begin
          fail($sformatf("cut list probe %0d: offset %0d not written", variant, i));
          break;
        end
      end
      tag_live[tag] = 0;
      free_tags.push_back(tag);
    end
    while (cmds_done == done_before) @(posedge clk);
    $display("[%0d] cut list probe: 8 faults under missing bytes reported", cycle);
  endtask

  // A packet of tag A is cut where its request has just used up the second
  // group of 64-byte entries, so the third group is still being read when the
  // background walk over the missing bytes starts. A packet of tag B arriving
  // then must get the cursor at once, not after the slow list read.
  task automatic walk_yield_probe();
    cmd_t ca = new;
    cmd_t cb = new;
    alloc_t a;
    int tag_a;
    int tag_b;
    int go_a;
    int go_b;
    int sent;
    longint unsigned stall;
    lat_min = 2000;
    lat_max = 2000;
    ready_pct = 100;
    din_gap_pct = 0;
    tag_a = free_tags.pop_front();
    tag_b = free_tags.pop_front();
    go_a = go_count[tag_a];
    go_b = go_count[tag_b];
    make_cmd(ca, tag_a, 1, 2048, FaultNone, 5);
    make_cmd(cb, tag_b, 1, 4096, FaultNone, 2);
    a = '0;
    a.kind = DescScsi;
    a.dir = DirRead;
    a.tag = tag_t'(tag_a);
    a.exp_len = 2048;
    a.list_addr = ca.list_addr;
    a.list_count = 16'(ca.entry_len.size());
    tag_live[tag_a] = 1;
    alloc_q.push_back(a);
    a.tag = tag_t'(tag_b);
    a.exp_len = 4096;
    a.list_addr = cb.list_addr;
    a.list_count = 16'(cb.entry_len.size());
    tag_live[tag_b] = 1;
    alloc_q.push_back(a);
    while (go_count[tag_a] == go_a || go_count[tag_b] == go_b) @(posedge clk);

    // Cut where the list crosses its second 64-byte line, so the request of A
    // waits there for the next group read when the end of the packet is seen
    sent = 64 * (4 + (64 - int'(ca.list_addr % 64)) / 16);
    send_din(tag_a, DinData, 0, 1024, ca, 1'b1, sent);
    while (beat_q.size() != 0) @(posedge clk);
    wait_cycles(600);

    // Tag B while the walk waits for the third group. That read keeps its long
    // latency, and the writes of B are made fast so they never hold B.
    lat_min = 20;
    lat_max = 20;
    send_din(tag_b, DinData, 0, 4096, cb, 1'b1);
    stall = 0;
    while (beat_q.size() != 0) begin
      @(posedge clk);
      if (din_beat_valid && !din_beat_ready) stall++;
    end
    $display("[%0d] walk yield probe: %0d stalled cycles on a packet behind a waiting walk", cycle,
             stall);
    if (stall > 16) fail("receive stream held by a background walk waiting for list entries");

    send_din(tag_a, DinData, 1024, 1024, ca, 1'b1);
    while (beat_q.size() != 0 || busy[tag_a] || busy[tag_b]) @(posedge clk);
    wait_cycles(20);
    for (int i = 0; i < 2048; i++) begin
      if (i >= sent && i < 1024) begin
        if (mem_byte(ca.host[i]) != pattern(ca.host[i])) begin
          fail($sformatf("cut packet wrote offset %0d", i));
          break;
        end
      end else if (mem_byte(ca.host[i]) != expect_mem[ca.host[i]]) begin
        fail($sformatf("tag %0d offset %0d not written", tag_a, i));
        break;
      end
    end
    for (int i = 0; i < 4096; i++) begin
      if (mem_byte(cb.host[i]) != expect_mem[cb.host[i]]) begin
        fail($sformatf("tag %0d offset %0d not written", tag_b, i));
        break;
      end
    end
    tag_live[tag_a] = 0;
    tag_live[tag_b] = 0;
    free_tags.push_back(tag_a);
    free_tags.push_back(tag_b);
  endtask

  // Lists and buffers that cross 4 GiB and 256 TiB lines, so the upper
  // address parts of the list fetcher and the cursors carry.
  task automatic high_addr_probe();
    longint unsigned list_keep = list_next;
    longint unsigned data_keep = data_next;
    for (int i = 0; i < 8; i++) begin
      // Every command gets lines of its own, so no list line is read again.
      longint unsigned list_line = (i < 4) ? 64'(64 + i) << 32 : 64'(2 * i - 7) << 48;
      longint unsigned data_line = (i < 4) ? 64'(80 + i) << 32 : 64'(2 * i - 6) << 48;
      int tag = free_tags.pop_front();
      list_next = list_line - 64'(16 * $urandom_range(14, 8));
      data_next = data_line - 64'($urandom_range(1500, 200));
      run_command(tag, i % 2 + 1, $urandom_range(1600, 800), FaultNone, 0, 700, 1'b1);
    end
    list_next = list_keep;
    data_next = data_keep;
    $display("[%0d] high address probe: 8 commands across 4 GiB and 256 TiB lines", cycle);
  endtask

  // A write segment over entries of 1 to 64 bytes streams in 512-byte requests,
  // so each request crosses several list cache refills. The tag is answered
  // after its first requests, while its grant is held, and the rest of the
  // segment follows with gaps, as the RTT engine's buffer space allows.
  task automatic dout_answer_probe(int rounds);
    int answers = 0;
    for (int round = 0; round < rounds; round++) begin
      cmd_t c = new;
      alloc_t a;
      int tag;
      int go_before;
      int done_before;
      int requests;
      int answer_after;
      tag = free_tags.pop_front();
      requests = $urandom_range(24, 8);
      make_cmd(c, tag, 2, 512 * requests, FaultNone, 0);
      c.err_base = tag_err_count[tag];
      a = '0;
      a.tag = tag_t'(tag);
      a.kind = DescScsi;
      a.dir = DirWrite;
      a.exp_len = len_t'(512 * requests);
      a.list_addr = c.list_addr;
      a.list_count = 16'(c.entry_len.size());
      list_base[tag] = c.list_addr;
      list_end[tag] = c.list_addr + 16 * c.entry_len.size();
      go_before = go_count[tag];
      tag_live[tag] = 1;
      alloc_q.push_back(a);
      while (go_count[tag] == go_before) @(posedge clk);

      grant_held[tag] <= 1'b1;
      wait_cycles($urandom_range(20, 1));
      done_before  = dout_done[tag];
      answer_after = $urandom_range(3);
      for (int q = 0; q < requests; q++) begin
        while (dout_done[tag] + 2 <= done_before + q) @(posedge clk);
        if ($urandom_range(1) == 0) wait_cycles($urandom_range(120));
        send_dout(c, 512 * q, 512, 512);
        if (q == answer_after) begin
          wait_cycles($urandom_range(60));
          answer_q.push_back(tag);
          answers++;
        end
      end
      while (dout_done[tag] != done_before + requests) @(posedge clk);

      // The grant closes with the last beat of the segment.
      grant_held[tag] <= 1'b0;
      @(posedge clk);
      while (busy[tag]) @(posedge clk);
      foreach (rd_q[i]) begin
        if (rd_q[i].addr + 16 * rd_q[i].len >= c.list_addr && rd_q[i].addr < list_end[tag])
          fail($sformatf("tag %0d list read at %h outstanding when busy fell", tag, rd_q[i].addr));
      end
      foreach (c.entry_len[e]) retired_line[c.list_addr+16*e] = 1;
      if (tag_err_count[tag] != c.err_base) fail($sformatf("tag %0d: unexpected tag error", tag));
      list_base.delete(tag);
      list_end.delete(tag);
      tag_live[tag] = 0;
      free_tags.push_back(tag);
    end
    $display("[%0d] Data Out answer probe: %0d tags answered while their segment streamed", cycle,
             answers);
  endtask

  task automatic default_settings();
    lat_min = 20;
    lat_max = 200;
    ready_pct = 80;
    interleave = 1;
    din_gap_pct = 10;
  endtask

  initial begin
    int seed;
    string test_name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dma_random";
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    if ($test$plusargs("DEBUG")) dbg_fd = $fopen("din_packets.log", "w");
    for (int t = 0; t < NumTags; t++) begin
      go_count[t] = 0;
      hdr_count[t] = 0;
      tag_err_count[t] = 0;
      tag_err_code[t] = ErrNone;
      tag_live[t] = 0;
      dout_done[t] = 0;
    end
    alloc = '0;
    grant_held = '0;
    din_hdr = '0;
    din_beat = '0;
    dout_rd = '0;
    desc_req = '0;
    cpl_req = '0;
    #1 rst_n = 1'b0;
    reset_dut(5);

    if (test_name == "dma_random") begin
      random_phase("small entries", 150, 24, 0, 3000, 700, 0);
      random_phase("mixed entries with faults", 200, 32, 4, 20000, 5000, 30);

      // Reset in the middle of traffic, then traffic from the first cycle after it.
      cmds_target += 60;
      desc_target += 10;
      cpl_target += 20;
      traffic(60, 24, 1, 8000, 2000, 10);
      wait_cycles(3000);
      reset_dut(4);
      $display("[%0d] reset in mid-traffic", cycle);
      random_phase("after reset", 120, 24, 4, 12000, 3000, 20);
    end else if (test_name == "dma_cut") begin
      cut_probe();
      default_settings();
      cut_pct = 30;
      random_phase("cut Data In", 150, 24, 4, 20000, 4000, 10);
    end else if (test_name == "dma_cut_list") begin
      cut_list_probe();
      default_settings();
      cut_pct = 40;
      random_phase("cut Data In over list faults", 150, 24, 1, 12000, 3000, 40);
    end else if (test_name == "dma_walk_yield") begin
      walk_yield_probe();
      default_settings();
    end else if (test_name == "dma_dout_answer") begin
      dout_answer_probe(12);
      fork
        dout_answer_probe(8);
      join_none
      random_phase("small entries beside answered segments", 100, 16, 0, 3000, 700, 0);
      wait fork;
    end else if (test_name == "dma_high_addr") begin
      high_addr_probe();
    end else if (test_name == "dma_perf") begin
      latency_probe();
      perf_reads("reads, 4 KiB entries at odd alignment", 32, 3, 5.0);
      perf_reads("reads, 512-byte entries", 8, 2, 5.0);
      perf_writes("writes, 8 KiB segments", 16, 8192);
      default_settings();
    end else begin
      $fatal(1, "unknown test %s", test_name);
    end

    wait_cycles(100);
    if (busy != '0) fail("busy left set at the end");
    if (rd_q.size() != 0 || b_q.size() != 0 || aw_q.size() != 0) fail("AXI traffic left over");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("%0d commands checked", cmds_checked);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    #500ms;
    $fatal(1, "timeout");
  end

endmodule
