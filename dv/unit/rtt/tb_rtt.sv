// Unit testbench of the RTT write engine at the small configuration.
module tb_rtt;

  import mo_pkg::*;

  localparam mo_cfg_t Cfg = MoSmallCfg;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned SegmentBytes = 512;  // DOUT_SEG of every test
  localparam int unsigned DataBeatBytes = AxiDataWidth / 8;
  localparam int unsigned LinkBeatBytes = LinkDataWidth / 8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  glb_cfg_t                    glb_cfg;
  logic                        grant_valid;
  logic                        grant_ready;
  grant_t                      grant;
  logic                        grant_done_valid;
  tag_t                        grant_done_tag;
  logic                        grant_lost_valid;
  tag_t                        grant_lost_tag;
  logic                        qry_valid;
  logic                        qry_ready;
  grant_t                      qry;
  logic          [NumTags-1:0] answered;
  logic          [NumTags-1:0] aborting;
  logic                        rd_valid;
  logic                        rd_ready;
  dout_rd_req_t                rd_req;
  logic                        data_valid;
  dout_rd_data_t               data;
  logic                        seg_valid;
  logic                        seg_ready;
  dout_seg_t                   seg;
  logic                        beat_valid;
  logic                        beat_ready;
  dout_beat_t                  beat;
  logic                        tag_err_valid;
  tag_err_t                    tag_err;
  logic                        err_valid;
  err_ev_t                     err_ev;

  mo_rtt #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .glb_cfg_i         (glb_cfg),
      .grant_valid_i     (grant_valid),
      .grant_ready_o     (grant_ready),
      .grant_i           (grant),
      .grant_done_valid_o(grant_done_valid),
      .grant_done_tag_o  (grant_done_tag),
      .grant_lost_valid_o(grant_lost_valid),
      .grant_lost_tag_o  (grant_lost_tag),
      .qry_grant_valid_i (qry_valid),
      .qry_grant_ready_o (qry_ready),
      .qry_grant_i       (qry),
      .answered_i        (answered),
      .aborting_i        (aborting),
      .dout_rd_valid_o   (rd_valid),
      .dout_rd_ready_i   (rd_ready),
      .dout_rd_o         (rd_req),
      .dout_data_valid_i (data_valid),
      .dout_data_i       (data),
      .dout_seg_valid_o  (seg_valid),
      .dout_seg_ready_i  (seg_ready),
      .dout_seg_o        (seg),
      .dout_beat_valid_o (beat_valid),
      .dout_beat_ready_i (beat_ready),
      .dout_beat_o       (beat),
      .tag_err_valid_o   (tag_err_valid),
      .tag_err_o         (tag_err),
      .err_valid_o       (err_valid),
      .err_o             (err_ev)
  );

  // CHECKS
  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  // Host memory byte at a transfer offset of a tag
  function automatic logic [7:0] byte_of(tag_t tag, len_t offset);
    return 8'(offset * 7 + (offset >> 8) * 13 + 32'(tag) * 61 + 5);
  endfunction

  // REFERENCE MODEL
  // A grant of count C at offset O leaves as segments at O, O + S, O + 2S and
  // so on, each min(S, bytes left) long, and a local grant as one segment.
  // Grants are served in the order they were taken.
  typedef struct {
    tag_t tag;
    lun_t lun;
    len_t offset;
    len_t length;
    bit   query;
    bit   grant_last;  // last segment of a receive parser grant
  } seg_exp_t;

  seg_exp_t expected             [      $];
  seg_exp_t taken                [      $];  // segments whose beats are still due
  int       beats_seen = 0;
  int       rtt_grants = 0;
  int       query_grants = 0;
  int       grants_sent          [NumTags];  // receive parser grants fully sent
  int       grants_done          [NumTags];
  int       segments_checked = 0;
  int       bytes_checked = 0;

  function automatic string describe(seg_exp_t s);
    return $sformatf(
        "tag %0d lun %0d offset %0d length %0d%s",
        s.tag,
        s.lun,
        s.offset,
        s.length,
        s.query ? " query" : ""
    );
  endfunction

  function automatic void expect_grant(grant_t g, bit query);
    len_t offset = g.offset;
    len_t left = g.count;
    if (query) begin
      expected.push_back('{g.tag, g.lun, offset, left, 1'b1, 1'b0});
      return;
    end
    while (left != 0) begin
      len_t length = (left > SegmentBytes) ? len_t'(SegmentBytes) : left;
      expected.push_back('{g.tag, g.lun, offset, length, 1'b0, left == length});
      offset += length;
      left -= length;
    end
  endfunction

  // MONITORS
  int seg_ready_pct = 100;
  int beat_ready_pct = 100;

  always @(posedge clk) begin
    if (rst_n) begin
      if (grant_valid && grant_ready) begin
        expect_grant(grant, 1'b0);
        rtt_grants++;
      end
      if (qry_valid && qry_ready) begin
        expect_grant(qry, 1'b1);
        query_grants++;
      end

      if (seg_valid && seg_ready) begin
        if (expected.size() == 0) begin
          fail($sformatf("segment of tag %0d at offset %0d not expected", seg.tag, seg.offset));
        end else begin
          automatic seg_exp_t want = expected.pop_front();
          automatic seg_exp_t got = '{seg.tag, seg.lun, seg.offset, seg.length, seg.query, 1'b0};
          if (got.tag != want.tag || got.lun != want.lun || got.offset != want.offset
              || got.length != want.length || got.query != want.query || seg.discard
              || seg.read_failed)
            fail({"segment ", describe(got), ", expected ", describe(want)});
          taken.push_back(want);
          segments_checked++;
        end
      end

      if (beat_valid && beat_ready) begin
        if (taken.size() == 0) begin
          fail("beat with no segment taken");
        end else begin
          automatic int beats = (int'(taken[0].length) + LinkBeatBytes - 1) / LinkBeatBytes;
          automatic bit last = beats_seen == beats - 1;
          for (int b = 0; b < int'(LinkBeatBytes); b++) begin
            automatic len_t index = len_t'(beats_seen * LinkBeatBytes + b);
            if (index < taken[0].length) begin
              automatic len_t at = taken[0].offset + index;
              automatic logic [7:0] want = byte_of(taken[0].tag, at);
              automatic logic [7:0] value = beat.data[8*b+:8];
              if (value !== want)
                fail($sformatf(
                     "tag %0d offset %0d is 0x%02x, expected 0x%02x", taken[0].tag, at, value, want
                     ));
              bytes_checked++;
            end
          end
          if (beat.last !== last)
            fail($sformatf("beat %0d of %0d has last %0d", beats_seen, beats, beat.last));
          beats_seen++;
          if (last) begin
            if (taken[0].grant_last) grants_sent[taken[0].tag]++;
            void'(taken.pop_front());
            beats_seen = 0;
          end
        end
      end

      // A grant is reported done once its last beat has been taken.
      if (grant_done_valid) begin
        grants_done[grant_done_tag]++;
        if (grants_done[grant_done_tag] > grants_sent[grant_done_tag])
          fail($sformatf("grant of tag %0d reported done before its last beat", grant_done_tag));
      end
      if (grant_lost_valid) fail($sformatf("grant of tag %0d lost", grant_lost_tag));
      if (tag_err_valid) fail($sformatf("tag error 0x%02x on tag %0d", tag_err.code, tag_err.tag));
      if (err_valid) fail($sformatf("error event 0x%02x", err_ev.code));
    end
  end

  // The sink takes beats only of a segment it has taken, as the transmit builder does.
  always @(negedge clk) begin
    seg_ready  <= $urandom_range(99) < seg_ready_pct;
    beat_ready <= taken.size() != 0 && $urandom_range(99) < beat_ready_pct;
  end

  // DATA OUT READS
  // Reads return in request order as packed 16-byte beats after a latency.
  typedef struct {
    dout_rd_req_t req;
    int           due;
  } read_t;

  read_t reads[$];
  bit    rd_open = 1'b0;  // reads are accepted
  int    rd_ready_pct = 100;
  int    latency_min = 10;
  int    latency_max = 40;
  int    data_gap_pct = 0;
  len_t  read_done = 0;  // bytes of the head read already returned

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) begin
      if (rd_req.length == 0 || rd_req.length > 512)
        fail($sformatf("read of %0d bytes", rd_req.length));
      reads.push_back('{rd_req, cycle + $urandom_range(latency_max, latency_min)});
    end
  end

  always @(negedge clk) begin
    rd_ready   <= rd_open && $urandom_range(99) < rd_ready_pct;
    data_valid <= 1'b0;
    data       <= '0;
    if (reads.size() != 0 && cycle >= reads[0].due && $urandom_range(99) >= data_gap_pct) begin
      automatic len_t left = reads[0].req.length - read_done;
      automatic int count = (left > DataBeatBytes) ? DataBeatBytes : int'(left);
      automatic dout_rd_data_t next = '0;
      for (int b = 0; b < count; b++) begin
        next.data[8*b+:8] = byte_of(reads[0].req.tag, reads[0].req.offset + read_done + len_t'(b));
      end
      next.nbytes = 5'(count);
      next.last   = left == len_t'(count);
      data_valid <= 1'b1;
      data <= next;
      if (next.last) begin
        void'(reads.pop_front());
        read_done = 0;
      end else begin
        read_done += len_t'(count);
      end
    end
  end

  // DRIVERS
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    grant_valid = 1'b0;
    grant = '0;
    qry_valid = 1'b0;
    qry = '0;
    answered = '0;
    aborting = '0;
    glb_cfg = '0;
    glb_cfg.enable = 1'b1;
    glb_cfg.max_dout_seg = DoutSegWidth'(SegmentBytes);
    glb_cfg.grant_limit = 3'(Cfg.GrantsPerTag);
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);
  endtask

  function automatic grant_t make_grant(int tag, int lun, int offset, int count);
    grant_t g;
    g.tag = tag_t'(tag);
    g.lun = lun_t'(lun);
    g.offset = len_t'(offset);
    g.count = len_t'(count);
    return g;
  endfunction

  // Offers a grant of the receive parser and holds it until it is taken.
  task automatic offer_grant(grant_t g);
    int accepted = rtt_grants;
    grant_valid = 1'b1;
    grant = g;
    while (rtt_grants == accepted) @(negedge clk);
    grant_valid = 1'b0;
  endtask

  // Waits until every expected segment and beat has been taken.
  task automatic drain(int bound);
    int start = cycle;
    while ((expected.size() != 0 || taken.size() != 0) && cycle - start < bound) @(negedge clk);
    if (expected.size() != 0 || taken.size() != 0)
      fail($sformatf("%0d segments not offered, %0d not sent", expected.size(), taken.size()));
    wait_cycles(50);
    if (seg_valid) fail("segment offered after the last grant was sent");
  endtask

  // TESTS
  // The grant queue is full behind a grant that waits for read requests. A
  // grant of the receive parser waits, and in the next cycle the transmit
  // builder offers the local grant of a Query write on another tag, which
  // goes first once the queue has room.
  task automatic test_query_behind_full_queue();
    grant_t waiting = make_grant(2, 2, 0, 700);
    grant_t query_grant = make_grant(3, 0, 0, 200);
    seg_ready_pct = 40 + $urandom_range(60);
    beat_ready_pct = 40 + $urandom_range(60);
    latency_min = 10 + $urandom_range(20);
    latency_max = latency_min + $urandom_range(100);
    data_gap_pct = $urandom_range(30);
    rd_ready_pct = 30 + $urandom_range(70);

    offer_grant(make_grant(0, 0, 0, 4096));
    offer_grant(make_grant(1, 1, 0, 1024));
    offer_grant(make_grant(0, 0, 4096, 1000));
    grant_valid = 1'b1;
    grant = waiting;
    wait_cycles(1);
    if (grant_ready) fail("grant queue not full while reads are held");
    qry_valid = 1'b1;
    qry = query_grant;
    wait_cycles(21);
    if (rtt_grants != 3 || query_grants != 0) fail("a grant was taken while the queue was full");

    // Reads resume and both waiting grants are taken, the local grant first.
    rd_open = 1'b1;
    while (grant_valid || qry_valid) begin
      @(negedge clk);
      if (query_grants != 0) qry_valid = 1'b0;
      if (rtt_grants == 4) grant_valid = 1'b0;
      if (rtt_grants == 4 && query_grants == 0) fail("grant taken ahead of the local grant");
    end
    drain(20000);
    if (rtt_grants != 4 || query_grants != 1)
      fail($sformatf("%0d grants and %0d local grants taken", rtt_grants, query_grants));
  endtask

  // MAIN
  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rtt_unit_query_behind_full_queue";
    void'($urandom(seed));
    reset_dut();
    case (test_name)
      "rtt_unit_query_behind_full_queue": test_query_behind_full_queue();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    for (int t = 0; t < int'(NumTags); t++) begin
      if (grants_done[t] != grants_sent[t])
        fail($sformatf("tag %0d: %0d grants sent, %0d done", t, grants_sent[t], grants_done[t]));
    end
    if (segments_checked == 0 || bytes_checked == 0) fail("no segment checked");
    $display("segments %0d, bytes %0d, cycles %0d", segments_checked, bytes_checked, cycle);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "timeout");
  end

endmodule
