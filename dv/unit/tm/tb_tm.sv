// Unit testbench of the recovery unit: walks, slots, timeouts and escalation.
module tb_tm;

  import mo_pkg::*;

  localparam mo_cfg_t Cfg = MoDefaultCfg;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumSlots = Cfg.NumTmSlots;
  localparam int WalkBound = 300;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  glb_cfg_t                           glb_cfg;
  tm_slot_req_t    [    NumSlots-1:0] slot_req;
  logic            [    NumSlots-1:0] doorbell;
  tm_slot_status_t [    NumSlots-1:0] status;
  logic                               alloc_valid;
  logic                               alloc_ready;
  alloc_t                             alloc;
  logic                               sent_valid;
  tag_t                               sent_tag;
  logic                               done_valid;
  tag_t                               done_tag;
  logic                               done_dropped;
  logic                               answer_valid;
  answer_t                            answer;
  logic            [NumTagErrSrc-1:0] tag_err_valid;
  tag_err_t        [NumTagErrSrc-1:0] tag_err;
  logic                               tm_resp_valid;
  tm_resp_t                           tm_resp;
  logic                               grant_lost_valid;
  tag_t                               grant_lost_tag;
  logic            [     NumTags-1:0] live;
  logic            [     NumTags-1:0] answered;
  logic            [     NumTags-1:0] aborting;
  logic            [     NumTags-1:0] rtt_block;
  logic            [     NumTags-1:0] cmd_drop;
  logic                               tm_req_valid;
  logic                               tm_req_ready;
  tm_req_t                            tm_req;
  logic                               cmd_hold;
  logic                               tm_cpl_valid;
  logic                               tm_cpl_ready;
  tm_cpl_t                            tm_cpl;
  logic                               fatal;
  logic                               idle;
  logic                               late;
  logic                               err_valid;
  err_ev_t                            err_ev;
  logic                               retire_valid;
  logic                               retire_ready;
  retire_t                            retire;
  logic                               free_valid;
  tag_t                               free_tag;

  mo_tm #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .glb_cfg_i         (glb_cfg),
      .tm_slot_req_i     (slot_req),
      .tm_doorbell_i     (doorbell),
      .tm_status_o       (status),
      .alloc_valid_i     (alloc_valid),
      .alloc_ready_o     (alloc_ready),
      .alloc_i           (alloc),
      .cmd_sent_valid_i  (sent_valid),
      .cmd_sent_tag_i    (sent_tag),
      .cmd_done_valid_i  (done_valid),
      .cmd_done_tag_i    (done_tag),
      .cmd_done_dropped_i(done_dropped),
      .answer_valid_i    (answer_valid),
      .answer_i          (answer),
      .tag_err_valid_i   (tag_err_valid),
      .tag_err_i         (tag_err),
      .tm_resp_valid_i   (tm_resp_valid),
      .tm_resp_i         (tm_resp),
      .grant_lost_valid_i(grant_lost_valid),
      .grant_lost_tag_i  (grant_lost_tag),
      .dma_busy_i        ('0),
      .grant_held_i      ('0),
      .live_o            (live),
      .answered_o        (answered),
      .aborting_o        (aborting),
      .rtt_block_o       (rtt_block),
      .cmd_drop_o        (cmd_drop),
      .tm_req_valid_o    (tm_req_valid),
      .tm_req_ready_i    (tm_req_ready),
      .tm_req_o          (tm_req),
      .cmd_hold_o        (cmd_hold),
      .tm_cpl_valid_o    (tm_cpl_valid),
      .tm_cpl_ready_i    (tm_cpl_ready),
      .tm_cpl_o          (tm_cpl),
      .fatal_o           (fatal),
      .idle_o            (idle),
      .late_o            (late),
      .err_valid_o       (err_valid),
      .err_o             (err_ev),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready),
      .retire_o          (retire),
      .free_valid_i      (free_valid),
      .free_tag_i        (free_tag)
  );

  // CHECKS
  function automatic void fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    errors++;
  endfunction

  // Expected entry response for a result, from the OUTCOME table
  function automatic logic [7:0] entry_resp(int outcome, logic [7:0] service);
    case (outcome)
      1: return service;
      2: return 8'h84;
      3: return 8'h80;
      4: return 8'h85;
      5: return 8'h82;
      default: return 8'h86;
    endcase
  endfunction

  // MONITORS
  typedef struct {
    int      at;
    tm_req_t req;
  } req_rec_t;

  req_rec_t req_q                  [$];
  tm_cpl_t  cpl_q                  [$];
  int       cpl_at                 [$];
  err_ev_t  err_q                  [$];
  int       err_at                 [$];
  int       late_count = 0;
  retire_t  retired                [int];
  int       retired_at             [int];
  int       free_due               [$];
  tag_t     free_pending           [$];
  int       tm_cpl_ready_pct = 100;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tm_req_valid && tm_req_ready) req_q.push_back('{at: cycle, req: tm_req});
      if (tm_cpl_valid && tm_cpl_ready) begin
        cpl_q.push_back(tm_cpl);
        cpl_at.push_back(cycle);
      end
      if (err_valid) begin
        err_q.push_back(err_ev);
        err_at.push_back(cycle);
      end
      if (late) late_count++;
      if (doorbell != '0 && !cmd_hold) fail("commands not held in a doorbell cycle");
      if (retire_valid && retire_ready) begin
        if (retired.exists(int'(retire.tag))) fail($sformatf("tag %0d retired twice", retire.tag));
        retired[int'(retire.tag)] = retire;
        retired_at[int'(retire.tag)] = cycle;
        free_pending.push_back(retire.tag);
        free_due.push_back(cycle + 3);
      end
    end
  end

  // The completion writer frees a retired tag a few cycles after its pick.
  always @(negedge clk) begin
    free_valid <= 1'b0;
    if (free_due.size() != 0 && cycle >= free_due[0]) begin
      void'(free_due.pop_front());
      free_valid <= 1'b1;
      free_tag   <= free_pending.pop_front();
    end
    tm_cpl_ready <= $urandom_range(99) < tm_cpl_ready_pct;
  end

  // DRIVERS
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    sent_valid = 1'b0;
    done_valid = 1'b0;
    done_dropped = 1'b0;
    answer_valid = 1'b0;
    tag_err_valid = '0;
    tm_resp_valid = 1'b0;
    grant_lost_valid = 1'b0;
    doorbell = '0;
    slot_req = '0;
    tm_req_ready = 1'b1;
    retire_ready = 1'b1;
    glb_cfg = '0;
    glb_cfg.enable = 1'b1;
    glb_cfg.tick_cycles = 16'd256;
    glb_cfg.cmd_timeout = '0;
    glb_cfg.tm_timeout = 15'd64;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    req_q.delete();
    cpl_q.delete();
    cpl_at.delete();
    err_q.delete();
    err_at.delete();
    retired.delete();
    retired_at.delete();
    late_count = 0;
  endtask

  // Commands live in the unit's own tables: kind, LUN byte, SQ and identifier
  desc_kind_e kind_of[int];
  lun_t       lun_of [int];
  qid_t       sq_of  [int];
  cmd_id_t    id_of  [int];
  bit         sent_of[int];

  task automatic alloc_tag(int tag, int sq, int cmd_id, int lun, desc_kind_e kind);
    @(negedge clk);
    if (!alloc_ready) fail("allocation not ready");
    alloc_valid = 1'b1;
    alloc = '0;
    alloc.tag = tag_t'(tag);
    alloc.sq_id = qid_t'(sq);
    alloc.cmd_id = cmd_id_t'(cmd_id);
    alloc.lun = lun_t'(lun);
    alloc.kind = kind;
    alloc.error = ErrNone;
    kind_of[tag] = kind;
    lun_of[tag] = lun_t'(lun);
    sq_of[tag] = qid_t'(sq);
    id_of[tag] = cmd_id_t'(cmd_id);
    sent_of[tag] = 1'b0;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // The command is offered, sent whole and let go by the transmit builder.
  task automatic send_cmd(int tag);
    @(negedge clk);
    sent_valid = 1'b1;
    sent_tag = tag_t'(tag);
    done_valid = 1'b1;
    done_tag = tag_t'(tag);
    done_dropped = 1'b0;
    sent_of[tag] = 1'b1;
    @(negedge clk);
    sent_valid = 1'b0;
    done_valid = 1'b0;
  endtask

  task automatic drop_cmd(int tag);
    @(negedge clk);
    done_valid = 1'b1;
    done_tag = tag_t'(tag);
    done_dropped = 1'b1;
    @(negedge clk);
    done_valid   = 1'b0;
    done_dropped = 1'b0;
  endtask

  task automatic answer_tag(int tag);
    @(negedge clk);
    answer_valid = 1'b1;
    answer = '0;
    answer.tag = tag_t'(tag);
    answer.upiu_type = UpiuResponse;
    @(negedge clk);
    answer_valid = 1'b0;
  endtask

  task automatic rtt_aborting(int tag);
    @(negedge clk);
    tag_err_valid[TagErrSrcRx] = 1'b1;
    tag_err[TagErrSrcRx] = '{tag: tag_t'(tag), code: ErrRxRttAborting};
    @(negedge clk);
    tag_err_valid = '0;
  endtask

  task automatic respond(int slot, int seq, bit rejected, logic [7:0] service);
    @(negedge clk);
    tm_resp_valid = 1'b1;
    tm_resp = '{
        slot: slot_t'(slot),
        seq: tm_seq_t'(seq),
        rejected: rejected,
        service_resp: service
    };
    @(negedge clk);
    tm_resp_valid = 1'b0;
  endtask

  task automatic ring(int slot, logic [7:0] func, int lun, int sq, int cmd_id, output int at);
    @(negedge clk);
    if (status[slot].busy) fail($sformatf("slot %0d busy at its doorbell", slot));
    slot_req[slot] = '{
        func: func,
        lun: lun_t'(lun),
        sq_id: qid_t'(sq),
        cmd_id: cmd_id_t'(cmd_id)
    };
    doorbell[slot] = 1'b1;
    at = cycle;
    @(negedge clk);
    doorbell[slot] = 1'b0;
    if (!status[slot].busy) fail($sformatf("slot %0d not busy the cycle after its doorbell", slot));
  endtask

  // Waits for the next request of one slot and checks its fields.
  task automatic expect_req(int slot, logic [7:0] func, int lun, int target, int seq, int since,
                            int bound);
    int found = -1;
    int start = cycle;
    while (found < 0 && cycle - start < bound + 20000) begin
      foreach (req_q[i]) begin
        if (found < 0 && req_q[i].req.task_tag[2:0] == slot_t'(slot)) found = i;
      end
      if (found < 0) @(negedge clk);
    end
    if (found < 0) begin
      fail($sformatf("slot %0d sent no request", slot));
      return;
    end
    begin
      req_rec_t rec = req_q[found];
      req_q.delete(found);
      $display("[%0d] slot %0d request %0d cycles after its start", cycle, slot, rec.at - since);
      if (rec.at - since > bound)
        fail(
            $sformatf(
            "slot %0d request %0d cycles after its doorbell, bound %0d", slot, rec.at - since, bound
            ));
      if (rec.req.func != func)
        fail($sformatf("slot %0d request function %h, expected %h", slot, rec.req.func, func));
      if (rec.req.lun != lun_t'(lun))
        fail($sformatf("slot %0d request LUN %h, expected %h", slot, rec.req.lun, lun));
      if (rec.req.target_tag != tag_t'(target))
        fail($sformatf("slot %0d target %0d, expected %0d", slot, rec.req.target_tag, target));
      if (rec.req.task_tag != {tm_seq_t'(seq), slot_t'(slot)})
        fail($sformatf("slot %0d task tag %h, expected sequence %0d", slot, rec.req.task_tag, seq));
    end
  endtask

  // Waits for the next entry of one slot and checks it.
  task automatic expect_cpl(int slot, logic [7:0] func, int sq, int cmd_id, logic [7:0] resp,
                            int bound, output int at);
    int found = -1;
    int start = cycle;
    at = -1;
    while (found < 0 && cycle - start < bound) begin
      foreach (cpl_q[i]) begin
        if (found < 0 && cpl_q[i].slot == slot_t'(slot)) found = i;
      end
      if (found < 0) @(negedge clk);
    end
    if (found < 0) begin
      fail($sformatf("slot %0d posted no entry", slot));
      return;
    end
    begin
      tm_cpl_t entry = cpl_q[found];
      at = cpl_at[found];
      cpl_q.delete(found);
      cpl_at.delete(found);
      if (entry.func != func || entry.sq_id != qid_t'(sq) || entry.cmd_id != cmd_id_t'(cmd_id)
          || entry.response != resp)
        fail($sformatf(
             "slot %0d entry func %h sq %0d cmd %h resp %h, expected %h %0d %h %h",
             slot,
             entry.func,
             entry.sq_id,
             entry.cmd_id,
             entry.response,
             func,
             sq,
             cmd_id,
             resp
             ));
    end
  endtask

  task automatic expect_retired(int tag, ans_src_e source, int bound);
    int start = cycle;
    while (!retired.exists(tag) && cycle - start < bound) @(negedge clk);
    if (!retired.exists(tag)) begin
      fail($sformatf("tag %0d did not retire", tag));
    end else begin
      if (retired[tag].source != source)
        fail($sformatf(
             "tag %0d retired with source %0d, expected %0d", tag, retired[tag].source, source));
      if (retired[tag].sq_id != sq_of[tag] || retired[tag].cmd_id != id_of[tag])
        fail($sformatf("tag %0d retired with wrong SQ or command identifier", tag));
    end
  endtask

  function automatic bit has_err(err_code_e code, bit tag_valid, int tag);
    foreach (err_q[i]) begin
      if (err_q[i].code == code && err_q[i].tag_valid == tag_valid && err_q[i].tag == tag_t'(tag))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fills the table: LUN byte 1 on every fourth tag, a Query every sixteenth
  // tag from 4, and a few unsent commands.
  task automatic fill_table();
    for (int t = 0; t < NumTags; t++) begin
      alloc_tag(t, t % 32, 16'h1000 + t, (t % 4 == 0) ? 1 : 2,
                (t % 16 == 4) ? DescQuery : DescScsi);
      if (t % 12 != 8) send_cmd(t);
    end
  endtask

  function automatic bit lun_scope(int t, int lun);
    return live[t] && !retired.exists(t) && kind_of[t] == DescScsi && lun_of[t] == lun_t'(lun) &&
        sent_of[t];
  endfunction

  // TESTS
  task automatic test_lu_reset();
    int at;
    int done_at;
    bit expect_abort[int];
    fill_table();
    ring(0, TmLuReset, 1, 0, 0, at);
    expect_req(0, TmLuReset, 1, 0, 0, at, WalkBound);
    for (int t = 0; t < NumTags; t++) begin
      expect_abort[t] = lun_scope(t, 1);
      if (aborting[t] != expect_abort[t])
        fail($sformatf("tag %0d aborting %0b, expected %0b", t, aborting[t], expect_abort[t]));
      if (cmd_drop[t] != expect_abort[t]) fail($sformatf("tag %0d command drop wrong", t));
    end
    if (cmd_hold) fail("commands held after the request was handed over");
    respond(0, 0, 1'b0, TmFunctionComplete);
    expect_cpl(0, TmLuReset, 0, 0, 8'h00, 100, done_at);
    for (int t = 0; t < NumTags; t++) begin
      if (expect_abort[t]) expect_retired(t, AnsAborted, 400);
    end
    wait_cycles(50);
    for (int t = 0; t < NumTags; t++) begin
      if (!expect_abort[t] && retired.exists(t)) fail($sformatf("tag %0d retired unscoped", t));
      if (aborting[t]) fail($sformatf("tag %0d still aborting", t));
    end
    if (status[0].outcome != TmOutDevice || status[0].service_resp != TmFunctionComplete)
      fail("slot 0 status does not hold the result");
  endtask

  task automatic test_walk_join();
    int at[NumSlots];
    int done_at;
    fill_table();
    ring(0, TmLuReset, 2, 0, 0, at[0]);
    wait_cycles(37);
    ring(1, TmAbortTask, 0, sq_of[101], id_of[101], at[1]);
    wait_cycles(40);
    ring(2, TmTargetReset, 0, 0, 0, at[2]);
    wait_cycles(20);
    ring(3, TmQueryTask, 0, sq_of[102], id_of[102], at[3]);
    ring(4, TmClearTaskSet, 1, 0, 0, at[4]);
    wait_cycles(60);
    // Query naming a command that does not exist, and Abort naming a Query
    ring(5, TmQueryTask, 0, 7, 16'hbeef, at[5]);
    ring(6, TmAbortTask, 0, sq_of[20], id_of[20], at[6]);
    expect_req(0, TmLuReset, 2, 0, 0, at[0], WalkBound);
    expect_req(1, TmAbortTask, lun_of[101], 101, 0, at[1], WalkBound);
    expect_req(2, TmTargetReset, 0, 0, 0, at[2], WalkBound);
    expect_req(3, TmQueryTask, lun_of[102], 102, 0, at[3], WalkBound);
    expect_req(4, TmClearTaskSet, 1, 0, 0, at[4], WalkBound);
    expect_cpl(5, TmQueryTask, 7, 16'hbeef, 8'h84, WalkBound + 50, done_at);
    if (done_at - at[5] > WalkBound + 10) fail("not-found result later than the walk bound");
    expect_cpl(6, TmAbortTask, sq_of[20], id_of[20], 8'h84, WalkBound + 50, done_at);
    if (!aborting[101]) fail("abort target not aborting");
    for (int t = 0; t < NumTags; t++) begin
      if (sent_of[t] && !aborting[t])
        fail($sformatf("sent tag %0d not aborting under target reset", t));
      if (!sent_of[t] && aborting[t]) fail($sformatf("unsent tag %0d aborting", t));
    end
    for (int s = 0; s < 5; s++) respond(s, 0, 1'b0, TmFunctionFailed);
    expect_cpl(0, TmLuReset, 0, 0, TmFunctionFailed, 100, done_at);
    expect_cpl(1, TmAbortTask, sq_of[101], id_of[101], TmFunctionFailed, 100, done_at);
    expect_cpl(2, TmTargetReset, 0, 0, TmFunctionFailed, 100, done_at);
    expect_cpl(3, TmQueryTask, sq_of[102], id_of[102], TmFunctionFailed, 100, done_at);
    expect_cpl(4, TmClearTaskSet, 0, 0, TmFunctionFailed, 100, done_at);
    wait_cycles(20);
    if (aborting != '0) fail("aborting left set after every result");
    if (answered != '0) fail("a failed request answered a tag");
    if (!idle) fail("unit not idle after every result");
  endtask

  task automatic test_abort();
    int at;
    int done_at;
    alloc_tag(7, 3, 16'h1234, 5, DescScsi);
    send_cmd(7);
    alloc_tag(9, 3, 16'h1235, 5, DescScsi);
    alloc_tag(10, 4, 16'h0001, 6, DescQuery);
    send_cmd(10);

    // The Response arrives before the abort's success and wins.
    ring(4, TmAbortTask, 0, 3, 16'h1234, at);
    expect_req(4, TmAbortTask, 5, 7, 0, at, WalkBound);
    if (!aborting[7] || !rtt_block[7]) fail("abort target not aborting");
    answer_tag(7);
    wait_cycles(10);
    if (retired.exists(7)) fail("scoped tag retired before its slot's result");
    respond(4, 0, 1'b0, TmFunctionComplete);
    expect_cpl(4, TmAbortTask, 3, 16'h1234, 8'h00, 100, done_at);
    expect_retired(7, AnsDevice, 100);

    // An unsent command is scoped, dropped and answered as aborted.
    ring(4, TmAbortTask, 0, 3, 16'h1235, at);
    expect_req(4, TmAbortTask, 5, 9, 1, at, WalkBound);
    if (!cmd_drop[9]) fail("unsent abort target not dropped");
    drop_cmd(9);
    respond(4, 1, 1'b0, TmFunctionSucceeded);
    expect_cpl(4, TmAbortTask, 3, 16'h1235, TmFunctionSucceeded, 100, done_at);
    expect_retired(9, AnsAborted, 100);

    // Abort Task naming a Query ends locally.
    ring(4, TmAbortTask, 0, 4, 16'h0001, at);
    expect_cpl(4, TmAbortTask, 4, 16'h0001, 8'h84, WalkBound + 50, done_at);
    if (req_q.size() != 0) fail("not-found abort sent a request");
    if (aborting[10]) fail("query tag aborting");
  endtask

  task automatic test_failed_abort_lost();
    int at;
    int done_at;
    alloc_tag(11, 2, 16'h0b0b, 4, DescScsi);
    send_cmd(11);
    ring(0, TmAbortTask, 0, 2, 16'h0b0b, at);
    expect_req(0, TmAbortTask, 4, 11, 0, at, WalkBound);
    rtt_aborting(11);
    respond(0, 0, 1'b0, TmFunctionFailed);
    expect_cpl(0, TmAbortTask, 2, 16'h0b0b, TmFunctionFailed, 100, done_at);
    if (!rtt_block[11]) fail("tag with lost traffic lets RTTs through");

    // The tag is expired at once and escalation aborts it.
    expect_req(EscSlot, TmAbortTask, 4, 11, 0, done_at, 400);
    if (!aborting[11]) fail("escalation target not aborting");
    respond(EscSlot, 0, 1'b0, TmFunctionComplete);
    expect_cpl(EscSlot, TmAbortTask, 2, 16'h0b0b, 8'h00, 100, done_at);
    expect_retired(11, AnsAborted, 100);
    if (retired.exists(11) && retired[11].error != ErrRxRttAborting)
      fail("dropped RTT error not kept on the tag");
  endtask

  task automatic test_slot_timeout();
    int at;
    int handed;
    int done_at;
    int tick = 256;
    glb_cfg.tm_timeout = 15'd2;
    alloc_tag(30, 1, 16'h0030, 1, DescScsi);
    send_cmd(30);
    ring(2, TmLuReset, 1, 0, 0, at);
    expect_req(2, TmLuReset, 1, 0, 0, at, WalkBound);
    handed = cycle;
    expect_cpl(2, TmLuReset, 0, 0, 8'h85, 6 * tick, done_at);
    if (done_at - handed < 2 * tick || done_at - handed > 4 * tick + 10)
      fail($sformatf("timeout after %0d cycles, expected 2 to 4 ticks", done_at - handed));
    if (status[2].outcome != TmOutTimedOut) fail("timeout outcome not kept");
    wait_cycles(4);
    if (!has_err(ErrTmTimeout, 1'b0, 2)) fail("request timeout not logged");
    if (answered[30] || aborting[30]) fail("timed-out reset left the tag answered or aborting");

    // The next request takes sequence number 1, and the late answer of the
    // timed-out one is dropped.
    ring(2, TmLuReset, 1, 0, 0, at);
    expect_req(2, TmLuReset, 1, 0, 1, at, WalkBound);
    respond(2, 0, 1'b0, TmFunctionComplete);
    wait_cycles(3);
    if (late_count != 1) fail($sformatf("late answers %0d, expected 1", late_count));
    if (answered[30]) fail("late answer applied");
    if (!status[2].busy) fail("late answer ended the request in flight");
    respond(2, 1, 1'b0, TmFunctionComplete);
    expect_cpl(2, TmLuReset, 0, 0, 8'h00, 100, done_at);
    expect_retired(30, AnsAborted, 100);

    // An answer for an idle slot is late traffic.
    respond(3, 0, 1'b0, TmFunctionComplete);
    wait_cycles(3);
    if (late_count != 2) fail("answer for an idle slot not counted late");
  endtask

  task automatic test_escalation_fatal();
    int at;
    int done_at;
    int tick = 256;
    glb_cfg.cmd_timeout = 15'd2;
    glb_cfg.tm_timeout  = 15'd1;
    alloc_tag(20, 5, 16'h2020, 3, DescScsi);
    at = cycle;
    send_cmd(20);
    wait_cycles(2 * tick - 20);
    if (err_q.size() != 0) fail("command expired early");
    expect_req(EscSlot, TmAbortTask, 3, 20, 0, at, 4 * tick + WalkBound);
    if (!has_err(ErrCmdTimeout, 1'b1, 20)) begin
      fail("command timeout not logged");
    end else if (err_at[0] - at < 2 * tick || err_at[0] - at > 4 * tick + 10) begin
      fail($sformatf("command expired %0d cycles after allocation", err_at[0] - at));
    end
    expect_cpl(EscSlot, TmAbortTask, 5, 16'h2020, 8'h85, 4 * tick, done_at);
    expect_req(EscSlot, TmLuReset, 3, 0, 1, done_at, 400);
    expect_cpl(EscSlot, TmLuReset, 5, 16'h2020, 8'h85, 4 * tick, done_at);
    expect_req(EscSlot, TmTargetReset, 0, 0, 2, done_at, 400);
    expect_cpl(EscSlot, TmTargetReset, 5, 16'h2020, 8'h85, 4 * tick, done_at);
    wait_cycles(4);
    if (!fatal) fail("fatal not set after the ladder");
    expect_retired(20, AnsDeviceLost, 100);
    wait_cycles(4);
    if (!has_err(ErrDeviceLost, 1'b0, 0)) fail("device lost not logged");

    // While fatal, a doorbell ends at once and an allocation is answered.
    ring(1, TmLuReset, 3, 0, 0, at);
    expect_cpl(1, TmLuReset, 0, 0, 8'h82, 20, done_at);
    if (req_q.size() != 0) fail("request sent while fatal");
    alloc_tag(21, 5, 16'h2121, 3, DescScsi);
    wait_cycles(2);
    if (!answered[21]) fail("allocation while fatal not answered");
    drop_cmd(21);
    expect_retired(21, AnsDeviceLost, 100);
    glb_cfg.enable = 1'b0;
    wait_cycles(2);
    if (fatal) fail("fatal not cleared with enable");
    glb_cfg.enable = 1'b1;
  endtask

  task automatic test_invalid_reject();
    int at;
    int done_at;
    alloc_tag(40, 9, 16'h4040, 7, DescScsi);
    send_cmd(40);
    ring(5, 8'h02, 7, 0, 0, at);
    expect_cpl(5, 8'h02, 0, 0, 8'h86, 20, done_at);
    if (status[5].outcome != TmOutInvalid) fail("invalid outcome not kept");
    ring(6, TmLuReset, 7, 0, 0, at);
    expect_req(6, TmLuReset, 7, 0, 0, at, WalkBound);
    if (!aborting[40]) fail("reset target not aborting");
    respond(6, 0, 1'b1, 8'h04);
    expect_cpl(6, TmLuReset, 0, 0, 8'h80, 100, done_at);
    if (status[6].outcome != TmOutRejected) fail("reject outcome not kept");
    wait_cycles(4);
    if (aborting[40] || answered[40]) fail("rejected reset left the tag aborting or answered");
  endtask

  // Each request takes the next number after the current one that no timed-out
  // request holds. Some requests time out and hold their number, and some late
  // answers free one in the cycle right before the next doorbell, most often
  // the number that comes next.
  task automatic test_seq_wrap();
    bit held[32];
    int current = 31;
    int at;
    int done_at;
    int expect_seq;
    int late_seq;
    int late_expected = 0;
    int held_count = 0;
    int candidates[$];
    glb_cfg.tick_cycles = 16'd16;
    glb_cfg.tm_timeout  = 15'd1;
    for (int n = 0; n < 80; n++) begin
      late_seq = -1;
      candidates.delete();
      foreach (held[k]) if (held[k]) candidates.push_back(k);
      if (held[(current+1)%32] && $urandom_range(1) == 0) begin
        late_seq = (current + 1) % 32;
      end else if (candidates.size() != 0 && $urandom_range(9) == 0) begin
        late_seq = candidates[$urandom_range(candidates.size()-1)];
      end
      if (late_seq >= 0) begin
        held[late_seq] = 1'b0;
        held_count--;
        late_expected++;
      end

      expect_seq = (current + 1) % 32;
      while (held[expect_seq]) expect_seq = (expect_seq + 1) % 32;

      @(negedge clk);
      if (late_seq >= 0) begin
        tm_resp_valid = 1'b1;
        tm_resp = '{
            slot: slot_t'(3),
            seq: tm_seq_t'(late_seq),
            rejected: 1'b0,
            service_resp: TmFunctionComplete
        };
        @(negedge clk);
        tm_resp_valid = 1'b0;
      end
      if (status[3].busy) fail("slot 3 busy at its doorbell");
      slot_req[3] = '{func: TmLuReset, lun: lun_t'(9), sq_id: '0, cmd_id: '0};
      doorbell[3] = 1'b1;
      at = cycle;
      @(negedge clk);
      doorbell[3] = 1'b0;
      expect_req(3, TmLuReset, 9, 0, expect_seq, at, WalkBound);
      current = expect_seq;

      if (held_count < 12 && $urandom_range(99) < 40) begin
        expect_cpl(3, TmLuReset, 0, 0, 8'h85, 200, done_at);
        held[current] = 1'b1;
        held_count++;
      end else begin
        respond(3, current, 1'b0, TmFunctionComplete);
        expect_cpl(3, TmLuReset, 0, 0, 8'h00, 100, done_at);
      end
    end
    wait_cycles(3);
    if (late_count != late_expected)
      fail($sformatf("late answers %0d, expected %0d", late_count, late_expected));
  endtask

  // A Response that reaches a tag while the walk passes it decides the Abort
  // Task: either the target is not found and nothing is sent, or it is scoped
  // and can't retire before the slot's result.
  task automatic test_abort_answered_in_walk();
    int at;
    int done_at;
    int tag;
    int seq;
    for (int offset = -4; offset <= 12; offset++) begin
      tag = 40 + 8 * (offset + 4);
      alloc_tag(tag, 1, 16'h5000 + tag, 2, DescScsi);
      send_cmd(tag);
      ring(1, TmAbortTask, 0, 1, 16'h5000 + tag, at);
      while (cycle < at + tag + offset) @(negedge clk);
      answer_tag(tag);
      while (req_q.size() == 0 && cpl_q.size() == 0 && cycle < at + WalkBound + 20) @(negedge clk);
      if (offset <= -3 && req_q.size() != 0)
        fail($sformatf("abort target %0d sent after its answer", tag));
      if (offset >= 8 && req_q.size() == 0) fail($sformatf("abort target %0d not sent", tag));
      if (req_q.size() != 0) begin
        seq = int'(req_q[0].req.task_tag[7:3]);
        expect_req(1, TmAbortTask, 2, tag, seq, at, WalkBound);
        wait_cycles(20);
        if (retired.exists(tag))
          fail($sformatf("sent abort target %0d retired before the result", tag));
        respond(1, seq, 1'b0, TmFunctionComplete);
        expect_cpl(1, TmAbortTask, 1, 16'h5000 + tag, 8'h00, 100, done_at);
      end else begin
        expect_cpl(1, TmAbortTask, 1, 16'h5000 + tag, 8'h84, WalkBound + 100, done_at);
      end
      expect_retired(tag, AnsDevice, 100);
      wait_cycles(10);
    end
  endtask

  // A command dropped just after a failed Abort Task released its scope has
  // still lost traffic, so the tag expires at once and escalation takes it.
  task automatic test_drop_after_failed_abort();
    int at;
    int done_at;
    alloc_tag(12, 2, 16'h0c0c, 4, DescScsi);
    ring(0, TmAbortTask, 0, 2, 16'h0c0c, at);
    expect_req(0, TmAbortTask, 4, 12, 0, at, WalkBound);
    if (!cmd_drop[12]) fail("unsent abort target not dropped");
    respond(0, 0, 1'b0, TmFunctionFailed);
    drop_cmd(12);
    expect_cpl(0, TmAbortTask, 2, 16'h0c0c, TmFunctionFailed, 100, done_at);
    expect_req(EscSlot, TmAbortTask, 4, 12, 0, done_at, 400);
    respond(EscSlot, 0, 1'b0, TmFunctionComplete);
    expect_cpl(EscSlot, TmAbortTask, 2, 16'h0c0c, 8'h00, 100, done_at);
    expect_retired(12, AnsAborted, 100);
  endtask

  // Once every number is held the slot stays busy, and clearing enable frees
  // them all.
  task automatic test_held_cleared();
    int at;
    int done_at;
    glb_cfg.tick_cycles = 16'd16;
    glb_cfg.tm_timeout  = 15'd1;
    for (int n = 0; n < 32; n++) begin
      ring(2, TmLuReset, 3, 0, 0, at);
      expect_req(2, TmLuReset, 3, 0, n, at, WalkBound);
      expect_cpl(2, TmLuReset, 0, 0, 8'h85, 200, done_at);
    end
    wait_cycles(4);
    if (!status[2].busy) fail("slot with every number held is not busy");
    glb_cfg.enable = 1'b0;
    wait_cycles(2);
    glb_cfg.enable = 1'b1;
    wait_cycles(2);
    if (status[2].busy) fail("slot still busy after enable was cleared");
    ring(2, TmLuReset, 3, 0, 0, at);
    expect_req(2, TmLuReset, 3, 0, 0, at, WalkBound);
    respond(2, 0, 1'b0, TmFunctionComplete);
    expect_cpl(2, TmLuReset, 0, 0, 8'h00, 100, done_at);
  endtask

  // The escalated tag is answered, retired and given to another command while
  // slot 7 still holds its failed Abort Task entry. The ladder must end there.
  task automatic test_esc_tag_reused();
    int at;
    int done_at;
    glb_cfg.cmd_timeout = 15'd2;
    alloc_tag(20, 5, 16'h2020, 3, DescScsi);
    at = cycle;
    send_cmd(20);
    expect_req(EscSlot, TmAbortTask, 3, 20, 0, at, 4 * 256 + WalkBound);
    tm_cpl_ready_pct = 0;
    respond(EscSlot, 0, 1'b0, TmFunctionFailed);
    wait_cycles(5);
    answer_tag(20);
    expect_retired(20, AnsDevice, 100);
    wait_cycles(10);
    glb_cfg.cmd_timeout = '0;
    alloc_tag(20, 6, 16'h3030, 7, DescScsi);
    send_cmd(20);
    wait_cycles(20);
    tm_cpl_ready_pct = 100;
    expect_cpl(EscSlot, TmAbortTask, 5, 16'h2020, TmFunctionFailed, 100, done_at);
    wait_cycles(600);
    if (req_q.size() != 0) fail("the ladder went on after its tag was answered and reused");
    if (aborting[20] || answered[20]) fail("the reused tag was aborted or answered");
  endtask

  // A Query starts its ladder at Target Reset. Its own response arrives while
  // the reset is out, so the failed reset ends the ladder without device lost.
  task automatic test_esc_answered_in_target();
    int at;
    int done_at;
    glb_cfg.cmd_timeout = 15'd2;
    alloc_tag(36, 9, 16'h3636, 5, DescQuery);
    at = cycle;
    send_cmd(36);
    expect_req(EscSlot, TmTargetReset, 0, 0, 0, at, 4 * 256 + WalkBound);
    answer_tag(36);
    respond(EscSlot, 0, 1'b0, TmFunctionFailed);
    expect_cpl(EscSlot, TmTargetReset, 9, 16'h3636, TmFunctionFailed, 100, done_at);
    expect_retired(36, AnsDevice, 100);
    wait_cycles(20);
    if (fatal) fail("device lost after the escalated tag was answered");
    if (has_err(ErrDeviceLost, 1'b0, 0)) fail("device lost logged after the tag was answered");
    if (req_q.size() != 0) fail("the ladder went on after its tag was answered");
  endtask

  function automatic int err_cycle(err_code_e code, int tag);
    foreach (err_q[i]) begin
      if (err_q[i].code == code && err_q[i].tag_valid && err_q[i].tag == tag_t'(tag))
        return err_at[i];
    end
    return -1;
  endfunction

  // CMD_TIMEOUT is raised from 0 while one command has been live for more
  // than 65,536 ticks and another for 50. The old one is already past the new
  // timeout and expires at the next sweep, and the young one after the full
  // timeout from its allocation. A tick of one cycle, below the register
  // clamp, keeps the run short, and a lap still spans only 256 ticks.
  task automatic test_timeout_raised();
    int tick = 1;
    int timeout = 1000;
    int old_at;
    int young_at;
    int raised_at;
    int seen;
    int done_at;
    glb_cfg.tick_cycles = 16'(tick);
    alloc_tag(50, 2, 16'h5050, 4, DescScsi);
    old_at = cycle;
    send_cmd(50);
    while (cycle < old_at + (65536 + 100 - 50) * tick) @(negedge clk);
    alloc_tag(60, 3, 16'h6060, 5, DescScsi);
    young_at = cycle;
    send_cmd(60);
    while (cycle < old_at + (65536 + 100) * tick) @(negedge clk);
    if (err_q.size() != 0) fail("a command expired while CMD_TIMEOUT was 0");
    glb_cfg.cmd_timeout = 15'(timeout);
    raised_at = cycle;

    while (err_cycle(
        ErrCmdTimeout, 50
    ) < 0 && cycle < raised_at + (timeout + 4) * tick)
      @(negedge clk);
    seen = err_cycle(ErrCmdTimeout, 50);
    if (seen < 0) begin
      fail("long-lived command did not expire");
    end else if (seen - raised_at > 2 * tick + NumTags + 10) begin
      fail($sformatf("long-lived command expired %0d cycles after the raise", seen - raised_at));
    end
    expect_req(EscSlot, TmAbortTask, 4, 50, 0, seen, 400);
    respond(EscSlot, 0, 1'b0, TmFunctionComplete);
    expect_cpl(EscSlot, TmAbortTask, 2, 16'h5050, 8'h00, 100, done_at);
    expect_retired(50, AnsAborted, 100);

    while (err_cycle(
        ErrCmdTimeout, 60
    ) < 0 && cycle < young_at + (timeout + 4) * tick + NumTags)
      @(negedge clk);
    seen = err_cycle(ErrCmdTimeout, 60);
    if (seen < 0) begin
      fail("young command did not expire");
    end else if (seen - young_at < timeout * tick
                 || seen - young_at > (timeout + 2) * tick + NumTags + 10) begin
      fail($sformatf("young command expired %0d cycles after allocation", seen - young_at));
    end
    expect_req(EscSlot, TmAbortTask, 5, 60, 1, seen, 400);
    respond(EscSlot, 1, 1'b0, TmFunctionComplete);
    expect_cpl(EscSlot, TmAbortTask, 3, 16'h6060, 8'h00, 100, done_at);
    expect_retired(60, AnsAborted, 100);
  endtask

  // CMD_TIMEOUT is raised from 0 and dropped again a few times while every tag
  // holds a command a few ticks old. The sweep compares one live tag in every
  // cycle, so each raise meets one, and none of them may expire this early.
  task automatic test_timeout_raised_full();
    int timeout = 1000;
    int tick = int'(glb_cfg.tick_cycles);
    int filled_at;
    fill_table();
    filled_at = cycle;
    wait_cycles(3 * tick);
    for (int i = 0; i < 6; i++) begin
      glb_cfg.cmd_timeout = 15'(timeout);
      wait_cycles($urandom_range(4, 40));
      glb_cfg.cmd_timeout = '0;
      wait_cycles($urandom_range(4, 40));
    end
    wait_cycles(2 * NumTags);
    if (cycle - filled_at + 4 * NumTags >= timeout * tick) fail("run too long for the check");
    foreach (err_q[i]) begin
      if (err_q[i].code == ErrCmdTimeout)
        fail($sformatf("tag %0d expired %0d cycles after the table was filled", err_q[i].tag,
                       err_at[i] - filled_at));
    end
    for (int t = 0; t < NumTags; t++) begin
      if (aborting[t] || answered[t]) fail($sformatf("tag %0d aborted or answered", t));
    end
  endtask

  // MAIN
  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tm_unit_lu_reset";
    void'($urandom(seed));
    tm_cpl_ready_pct = 60;
    reset_dut();
    case (test_name)
      "tm_unit_lu_reset": test_lu_reset();
      "tm_unit_walk_join": test_walk_join();
      "tm_unit_abort": test_abort();
      "tm_unit_failed_abort_lost": test_failed_abort_lost();
      "tm_unit_slot_timeout": test_slot_timeout();
      "tm_unit_escalation_fatal": test_escalation_fatal();
      "tm_unit_invalid_reject": test_invalid_reject();
      "tm_unit_seq_wrap": test_seq_wrap();
      "tm_unit_esc_tag_reused": test_esc_tag_reused();
      "tm_unit_esc_answered_in_target": test_esc_answered_in_target();
      "tm_unit_held_cleared": test_held_cleared();
      "tm_unit_drop_after_failed_abort": test_drop_after_failed_abort();
      "tm_unit_abort_answered_in_walk": test_abort_answered_in_walk();
      "tm_unit_timeout_raised": test_timeout_raised();
      "tm_unit_timeout_raised_full": test_timeout_raised_full();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(20);
    if (req_q.size() != 0) fail($sformatf("%0d unexpected requests", req_q.size()));
    if (cpl_q.size() != 0) fail($sformatf("%0d unexpected entries", cpl_q.size()));
    if (idle && cmd_hold) fail("commands held while every slot is idle");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "timeout");
  end

endmodule
