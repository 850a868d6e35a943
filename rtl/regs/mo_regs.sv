// Register file, doorbells and error log behind the AXI4-Lite port.
module mo_regs
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    parameter type axil_req_t = mo_pkg::axil_req_t,
    parameter type axil_rsp_t = mo_pkg::axil_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // The protection bits and the byte offset inside a word carry no meaning here.
    // verilator lint_off UNUSEDSIGNAL
    input  axil_req_t                            axil_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axil_rsp_t                            axil_rsp_o,
    output glb_cfg_t                             glb_cfg_o,
    output sq_cfg_t         [ Cfg.NumQueues-1:0] sq_cfg_o,
    output cq_cfg_t         [ Cfg.NumQueues-1:0] cq_cfg_o,
    output qptr_t           [ Cfg.NumQueues-1:0] sq_tail_o,
    output qptr_t           [ Cfg.NumQueues-1:0] cq_head_o,
    output logic            [ Cfg.NumQueues-1:0] cq_head_wr_o,
    input  qptr_t           [ Cfg.NumQueues-1:0] sq_head_i,
    input  logic            [ Cfg.NumQueues-1:0] sq_halted_i,
    input  qptr_t           [ Cfg.NumQueues-1:0] cq_tail_i,
    input  logic                                 sqf_idle_i,
    input  logic                                 tag_idle_i,
    input  logic                                 cpl_idle_i,
    input  logic                                 tm_idle_i,
    input  logic                                 fatal_i,
    input  logic            [               1:0] late_i,
    input  logic            [     NumErrSrc-1:0] err_valid_i,
    input  err_ev_t         [     NumErrSrc-1:0] err_i,
    input  logic                                 tm_err_valid_i,
    input  err_ev_t                              tm_err_i,
    output tm_slot_req_t    [Cfg.NumTmSlots-1:0] tm_slot_req_o,
    output logic            [Cfg.NumTmSlots-1:0] tm_doorbell_o,
    input  tm_slot_status_t [Cfg.NumTmSlots-1:0] tm_status_i,
    output logic                                 event_irq_o
);

  localparam int unsigned NumQueues = Cfg.NumQueues;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumTmSlots = Cfg.NumTmSlots;
  localparam int unsigned GrantsPerTag = Cfg.GrantsPerTag;
  localparam int unsigned QueueIdxWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned NumLogSrc = NumErrSrc + 2;
  localparam int unsigned ErrSrcRegs = NumErrSrc;  // doorbell errors raised here
  localparam int unsigned ErrSrcTm = NumErrSrc + 1;

  typedef logic [AxilDataWidth-1:0] word_t;
  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [AxilDataWidth/8-1:0] strb_t;

  // IDENTITY
  localparam word_t IdValue = 32'h4D4F_5546;
  localparam word_t VersionValue = 32'h0001_0001;
  localparam word_t CapsValue = {8'(Cfg.NumGrants), 8'(NumQueues), 16'(NumTags)};

  // ADDRESS MAP
  localparam logic [3:0] PageGlobal = 4'h0;
  localparam logic [3:0] PageSq = 4'h1;
  localparam logic [3:0] PageCq = 4'h2;

  localparam logic [4:0] WordId = 5'h00;
  localparam logic [4:0] WordVersion = 5'h01;
  localparam logic [4:0] WordCaps = 5'h02;
  localparam logic [4:0] WordCtrl = 5'h04;
  localparam logic [4:0] WordStatus = 5'h05;
  localparam logic [4:0] WordTagLimit = 5'h06;
  localparam logic [4:0] WordDoutSeg = 5'h07;
  localparam logic [4:0] WordGrantLimit = 5'h08;
  localparam logic [4:0] WordTmCq = 5'h09;
  localparam logic [4:0] WordIntCause = 5'h0A;
  localparam logic [4:0] WordIntMask = 5'h0B;
  localparam logic [4:0] WordErrCount = 5'h0C;
  localparam logic [4:0] WordErrLog = 5'h0D;
  localparam logic [4:0] WordErrLost = 5'h0E;
  localparam logic [4:0] WordLateCount = 5'h0F;
  localparam logic [4:0] WordTick = 5'h10;
  localparam logic [4:0] WordCmdTimeout = 5'h11;
  localparam logic [4:0] WordTmTimeout = 5'h12;

  localparam logic [4:0] WordBaseLo = 5'h0;
  localparam logic [4:0] WordBaseHi = 5'h1;
  localparam logic [4:0] WordSize = 5'h2;
  localparam logic [4:0] WordQueueCtrl = 5'h3;
  localparam logic [4:0] WordDoorbell = 5'h4;
  localparam logic [4:0] WordPointer = 5'h5;

  localparam logic [4:0] WordTmReq = 5'h0;
  localparam logic [4:0] WordTmCmdId = 5'h1;
  localparam logic [4:0] WordTmDoorbell = 5'h2;
  localparam logic [4:0] WordTmStatus = 5'h3;
  localparam logic [4:0] SlotPage = 5'b00010;  // byte address bits 11:7 of 0x0100 to 0x017F

  // Field limits
  localparam qsize_t MinQueueSize = 13'd2;
  localparam qsize_t MaxQueueSize = 13'd4096;
  localparam logic [DoutSegWidth-1:0] MinDoutSeg = 17'd64;
  localparam logic [DoutSegWidth-1:0] MaxDoutSeg = 17'd65536;
  localparam logic [DoutSegWidth-1:0] ResetDoutSeg = 17'd8192;
  localparam logic [TagWidth:0] MaxTagLimit = (TagWidth + 1)'(NumTags);
  localparam logic [2:0] MaxGrantLimit = 3'(GrantsPerTag);
  localparam logic [7:0] CqTagOffset = 8'h20;  // log tag field of a CQ doorbell error
  localparam logic [15:0] CqInfoOffset = 16'h100;
  localparam logic [15:0] MinTick = 16'd256;
  localparam logic [15:0] ResetTick = 16'd4096;
  localparam logic [14:0] ResetTmTimeout = 15'd1024;
  localparam slot_t LastSwSlot = slot_t'(EscSlot - 1);

  typedef enum logic [2:0] {
    AreaNone,
    AreaGlobal,
    AreaSlot,
    AreaSq,
    AreaCq
  } area_e;

  typedef struct packed {
    area_e      area;
    queue_idx_t index;
    slot_t      slot;
    logic [4:0] word;
  } reg_sel_t;

  // Takes the word address, bits 15:2 of the byte address.
  function automatic reg_sel_t decode(logic [AxilAddrWidth-1:2] addr);
    reg_sel_t sel;
    logic [QueueIdWidth-1:0] number;
    number = addr[6+:QueueIdWidth];
    sel.area = AreaNone;
    sel.index = queue_idx_t'(number);
    sel.slot = addr[6:4];
    sel.word = {1'b0, addr[5:2]};
    case (addr[15:12])
      PageGlobal: begin
        if (addr[11:7] == '0) begin
          sel.area = AreaGlobal;
          sel.word = addr[6:2];
        end else if (addr[11:7] == SlotPage) begin
          sel.area = AreaSlot;
          sel.word = {3'b0, addr[3:2]};
        end
      end
      PageSq:  if (!addr[11] && 32'(number) < NumQueues) sel.area = AreaSq;
      PageCq:  if (!addr[11] && 32'(number) < NumQueues) sel.area = AreaCq;
      default: sel.area = AreaNone;
    endcase
    return sel;
  endfunction

  // READ VIEWS
  // Every readable word gets one bit, decoded as its address is taken, so the
  // read data is a flat AND-OR of the words.
  localparam int unsigned NumViews = 33;

  typedef logic [NumViews-1:0] view_hot_t;
  typedef logic [NumTmSlots-1:0] slot_hot_t;

  localparam area_e ViewArea[NumViews] = '{
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaGlobal,
      AreaSlot,
      AreaSlot,
      AreaSlot,
      AreaSq,
      AreaSq,
      AreaSq,
      AreaSq,
      AreaSq,
      AreaSq,
      AreaCq,
      AreaCq,
      AreaCq,
      AreaCq,
      AreaCq,
      AreaCq
  };
  localparam logic [4:0] ViewWord[NumViews] = '{
      WordId,
      WordVersion,
      WordCaps,
      WordCtrl,
      WordStatus,
      WordTagLimit,
      WordDoutSeg,
      WordGrantLimit,
      WordTmCq,
      WordIntCause,
      WordIntMask,
      WordErrCount,
      WordErrLog,
      WordErrLost,
      WordLateCount,
      WordTick,
      WordCmdTimeout,
      WordTmTimeout,
      WordTmReq,
      WordTmCmdId,
      WordTmStatus,
      WordBaseLo,
      WordBaseHi,
      WordSize,
      WordQueueCtrl,
      WordDoorbell,
      WordPointer,
      WordBaseLo,
      WordBaseHi,
      WordSize,
      WordQueueCtrl,
      WordDoorbell,
      WordPointer
  };

  function automatic view_hot_t view_decode(area_e area, logic [4:0] word);
    view_hot_t hot;
    for (int unsigned v = 0; v < NumViews; v++) begin
      hot[v] = (area == ViewArea[v]) && (word == ViewWord[v]);
    end
    return hot;
  endfunction

  function automatic logic [AxilDataWidth-1:0] strobe_mask(strb_t strb);
    logic [AxilDataWidth-1:0] mask;
    for (int unsigned b = 0; b < AxilDataWidth / 8; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // STATE
  glb_cfg_t                     glb_q;
  sq_cfg_t      [NumQueues-1:0] sq_cfg_q;
  cq_cfg_t      [NumQueues-1:0] cq_cfg_q;
  qptr_t        [NumQueues-1:0] sq_tail_q;
  qptr_t        [NumQueues-1:0] cq_head_q;
  logic         [NumQueues-1:0] cq_head_wr_q;
  logic         [NumQueues-1:0] cq_phase_q;
  qptr_t        [NumQueues-1:0] cq_tail_seen_q;
  logic         [NumQueues-1:0] cq_phase;
  logic         [NumQueues-1:0] cq_enable_seen_q;
  logic         [NumQueues-1:0] cq_enable_late_q;
  logic                         idle_q;
  tm_slot_req_t                 slot_req_q       [NumTmSlots];
  logic         [NumCauses-1:0] cause_q;
  logic         [NumCauses-1:0] mask_q;

  // ERROR LOG
  logic         [NumLogSrc-1:0] log_valid;
  err_ev_t      [NumLogSrc-1:0] log_ev;
  logic                         db_err_valid;
  err_ev_t                      db_err;
  logic                         log_any;
  logic                         log_pop;
  word_t                        log_word;
  word_t                        err_count;
  word_t                        err_lost;
  word_t                        late_count;

  always_comb begin
    for (int unsigned s = 0; s < NumErrSrc; s++) begin
      log_valid[s] = err_valid_i[s];
      log_ev[s] = err_i[s];
    end
    log_valid[ErrSrcRegs] = db_err_valid;
    log_ev[ErrSrcRegs] = db_err;
    log_valid[ErrSrcTm] = tm_err_valid_i;
    log_ev[ErrSrcTm] = tm_err_i;
  end

  assign log_any = |log_valid;

  mo_regs_errlog #(
      .NumSrc(NumLogSrc),
      .Depth (16)
  ) u_errlog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .err_valid_i (log_valid),
      .err_i       (log_ev),
      .late_i      (late_i),
      .pop_i       (log_pop),
      .log_word_o  (log_word),
      .err_count_o (err_count),
      .err_lost_o  (err_lost),
      .late_count_o(late_count)
  );

  // REGISTER VIEW
  // Everything a read shows of one submission and one completion queue
  typedef struct packed {
    sq_cfg_t cfg;
    qptr_t   tail;
    logic    halted;
    qptr_t   head;
  } sq_view_t;

  typedef struct packed {
    cq_cfg_t cfg;
    qptr_t   head;
    logic    phase;
    qptr_t   tail;
  } cq_view_t;

  sq_view_t [NumQueues-1:0] sq_view;
  cq_view_t [NumQueues-1:0] cq_view;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      sq_view[q].cfg = sq_cfg_q[q];
      sq_view[q].tail = sq_tail_q[q];
      sq_view[q].halted = sq_halted_i[q];
      sq_view[q].head = sq_head_i[q];
      cq_view[q].cfg = cq_cfg_q[q];
      cq_view[q].head = cq_head_q[q];
      cq_view[q].phase = cq_phase[q];
      cq_view[q].tail = cq_tail_i[q];
    end
  end

  function automatic word_t view(view_hot_t hot, slot_hot_t slot_hot, sq_view_t sqv, cq_view_t cqv);
    word_t           values [NumViews];
    word_t           value;
    sq_cfg_t         sq;
    cq_cfg_t         cq;
    tm_slot_req_t    req;
    tm_slot_status_t status;
    sq = sqv.cfg;
    cq = cqv.cfg;
    status = '0;
    req = '0;
    for (int unsigned t = 0; t < NumTmSlots; t++) begin
      if (slot_hot[t]) begin
        status |= tm_status_i[t];
        req |= (t == EscSlot) ? tm_status_i[t].req : slot_req_q[t];
      end
    end

    // Global words, in the order of ViewWord
    values[0] = IdValue;
    values[1] = VersionValue;
    values[2] = CapsValue;
    values[3] = word_t'(glb_q.enable);
    values[4] = {30'b0, fatal_i, idle_q};
    values[5] = word_t'(glb_q.tag_limit);
    values[6] = word_t'(glb_q.max_dout_seg);
    values[7] = word_t'(glb_q.grant_limit);
    values[8] = word_t'(glb_q.tm_cq);
    values[9] = word_t'(cause_q);
    values[10] = word_t'(mask_q);
    values[11] = err_count;
    values[12] = log_word;
    values[13] = err_lost;
    values[14] = late_count;
    values[15] = word_t'(glb_q.tick_cycles);
    values[16] = word_t'(glb_q.cmd_timeout);
    values[17] = word_t'(glb_q.tm_timeout);

    // Task management slot
    values[18] = {11'b0, req.sq_id, req.lun, req.func};
    values[19] = word_t'(req.cmd_id);
    values[20] = {16'b0, status.service_resp, 4'b0, status.outcome, status.busy};

    // Submission queue
    values[21] = {sq.base[31:6], 6'b0};
    values[22] = sq.base[63:32];
    values[23] = word_t'(sq.size);
    values[24] = {8'b0, sq.weight, 3'b0, sq.cq_id, 7'b0, sq.enable};
    values[25] = word_t'(sqv.tail);
    values[26] = {15'b0, sqv.halted, 4'b0, sqv.head};

    // Completion queue
    values[27] = {cq.base[31:4], 4'b0};
    values[28] = cq.base[63:32];
    values[29] = word_t'(cq.size);
    values[30] = {cq.coalesce_time, cq.coalesce_count, 6'b0, cq.irq_enable, cq.enable};
    values[31] = word_t'(cqv.head);
    values[32] = {15'b0, cqv.phase, 4'b0, cqv.tail};

    value = '0;
    for (int unsigned v = 0; v < NumViews; v++) begin
      value |= values[v] & {AxilDataWidth{hot[v]}};
    end
    return value;
  endfunction

  // READ CHANNEL
  logic                      ar_ready_q;
  logic                      ar_held_q;
  reg_sel_t                  rd_sel_q;
  view_hot_t                 rd_view_hot_q;
  slot_hot_t                 rd_slot_hot_q;
  // The queue of an access is decoded to one-hot as the address is taken.
  // Each queue's base and its other fields are picked by separate copies, so
  // that no select bit loads more than about 64 gates.
  logic      [NumQueues-1:0] rd_sq_base_hot_q;
  logic      [NumQueues-1:0] rd_sq_hot_q;
  logic      [NumQueues-1:0] rd_cq_base_hot_q;
  logic      [NumQueues-1:0] rd_cq_hot_q;
  logic      [NumQueues-1:0] ar_hot;
  sq_view_t                  rd_sq_pick;
  cq_view_t                  rd_cq_pick;
  logic                      rd_log_q;  // rd_sel_q names ERR_LOG
  reg_sel_t                  ar_sel;
  logic                      r_valid_q;
  word_t                     r_data_q;
  logic                      ar_fire;
  logic                      r_fire;
  logic                      rd_fetch;
  logic                      ar_held_d;

  assign ar_fire   = axil_req_i.ar_valid && ar_ready_q;
  assign r_fire    = r_valid_q && axil_req_i.r_ready;
  assign rd_fetch  = ar_held_q && !r_valid_q;
  assign ar_held_d = (ar_held_q && !r_fire) || ar_fire;
  assign ar_sel    = decode(axil_req_i.ar.addr[AxilAddrWidth-1:2]);
  assign log_pop   = rd_fetch && rd_log_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      ar_held_q  <= 1'b0;
      r_valid_q  <= 1'b0;
    end else begin
      ar_ready_q <= !ar_held_d;
      ar_held_q  <= ar_held_d;
      if (rd_fetch) begin
        r_valid_q <= 1'b1;
      end else if (r_fire) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // The read address is decoded as it is taken, to keep the decode off the wide
  // read multiplexer. The read data follows the view while no response is held,
  // so that only the response flag gates it.
  assign ar_hot = NumQueues'(1) << ar_sel.index;

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      rd_sel_q <= ar_sel;
      rd_view_hot_q <= view_decode(ar_sel.area, ar_sel.word);
      rd_slot_hot_q <= NumTmSlots'(1) << ar_sel.slot;
      rd_sq_base_hot_q <= ar_hot;
      rd_sq_hot_q <= ar_hot;
      rd_cq_base_hot_q <= ar_hot;
      rd_cq_hot_q <= ar_hot;
      rd_log_q <= (ar_sel.area == AreaGlobal) && (ar_sel.word == WordErrLog);
    end
    if (!r_valid_q) begin
      r_data_q <= view(rd_view_hot_q, rd_slot_hot_q, rd_sq_pick, rd_cq_pick);
    end
  end

  // QUEUE PICK
  function automatic sq_view_t pick_sq(sq_view_t [NumQueues-1:0] views,
                                       logic [NumQueues-1:0] base_hot, logic [NumQueues-1:0] hot);
    sq_view_t pick;
    pick = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (base_hot[q]) begin
        pick.cfg.base |= views[q].cfg.base;
      end
      if (hot[q]) begin
        pick.cfg.size |= views[q].cfg.size;
        pick.cfg.enable |= views[q].cfg.enable;
        pick.cfg.cq_id |= views[q].cfg.cq_id;
        pick.cfg.weight |= views[q].cfg.weight;
        pick.tail |= views[q].tail;
        pick.halted |= views[q].halted;
        pick.head |= views[q].head;
      end
    end
    return pick;
  endfunction

  function automatic cq_view_t pick_cq(cq_view_t [NumQueues-1:0] views,
                                       logic [NumQueues-1:0] base_hot, logic [NumQueues-1:0] hot);
    cq_view_t pick;
    pick = '0;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (base_hot[q]) begin
        pick.cfg.base |= views[q].cfg.base;
      end
      if (hot[q]) begin
        pick.cfg.size |= views[q].cfg.size;
        pick.cfg.enable |= views[q].cfg.enable;
        pick.cfg.irq_enable |= views[q].cfg.irq_enable;
        pick.cfg.coalesce_count |= views[q].cfg.coalesce_count;
        pick.cfg.coalesce_time |= views[q].cfg.coalesce_time;
        pick.head |= views[q].head;
        pick.phase |= views[q].phase;
        pick.tail |= views[q].tail;
      end
    end
    return pick;
  endfunction

  assign rd_sq_pick = pick_sq(sq_view, rd_sq_base_hot_q, rd_sq_hot_q);
  assign rd_cq_pick = pick_cq(cq_view, rd_cq_base_hot_q, rd_cq_hot_q);

  // WRITE CHANNEL
  logic                      aw_ready_q;
  logic                      w_ready_q;
  logic                      aw_held_q;
  logic                      w_held_q;
  logic                      wr_busy_q;
  logic                      commit_q;
  logic                      b_valid_q;
  reg_sel_t                  wr_addr_sel_q;  // the held write address, decoded
  view_hot_t                 wr_view_hot_q;
  slot_hot_t                 wr_slot_hot_q;
  word_t                     wr_data_q;
  strb_t                     wr_strb_q;
  reg_sel_t                  wr_sel_q;
  word_t                     wr_value_q;
  logic                      aw_fire;
  logic                      w_fire;
  logic                      b_fire;
  logic                      wr_start;
  logic                      aw_held_d;
  logic                      w_held_d;
  reg_sel_t                  wr_sel;
  word_t                     wr_mask;
  logic      [NumQueues-1:0] aw_hot;
  logic      [NumQueues-1:0] wr_sq_base_hot_q;
  logic      [NumQueues-1:0] wr_sq_hot_q;
  logic      [NumQueues-1:0] wr_cq_base_hot_q;
  logic      [NumQueues-1:0] wr_cq_hot_q;
  sq_view_t                  wr_sq_pick;
  cq_view_t                  wr_cq_pick;
  reg_sel_t                  aw_sel;

  assign aw_fire = axil_req_i.aw_valid && aw_ready_q;
  assign w_fire = axil_req_i.w_valid && w_ready_q;
  assign b_fire = b_valid_q && axil_req_i.b_ready;
  assign wr_start = aw_held_q && w_held_q && !wr_busy_q;
  assign aw_held_d = (aw_held_q && !b_fire) || aw_fire;
  assign w_held_d = (w_held_q && !b_fire) || w_fire;
  assign wr_sel = wr_addr_sel_q;
  assign wr_mask = strobe_mask(wr_strb_q);
  assign aw_sel = decode(axil_req_i.aw.addr[AxilAddrWidth-1:2]);
  assign aw_hot = NumQueues'(1) << aw_sel.index;
  assign wr_sq_pick = pick_sq(sq_view, wr_sq_base_hot_q, wr_sq_hot_q);
  assign wr_cq_pick = pick_cq(cq_view, wr_cq_base_hot_q, wr_cq_hot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      wr_busy_q  <= 1'b0;
      commit_q   <= 1'b0;
      b_valid_q  <= 1'b0;
    end else begin
      aw_ready_q <= !aw_held_d;
      w_ready_q  <= !w_held_d;
      aw_held_q  <= aw_held_d;
      w_held_q   <= w_held_d;
      commit_q   <= wr_start;
      if (wr_start) begin
        wr_busy_q <= 1'b1;
      end else if (b_fire) begin
        wr_busy_q <= 1'b0;
      end
      if (commit_q) begin
        b_valid_q <= 1'b1;
      end else if (b_fire) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Strobed bytes replace those of the current value.
  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      wr_addr_sel_q <= aw_sel;
      wr_view_hot_q <= view_decode(aw_sel.area, aw_sel.word);
      wr_slot_hot_q <= NumTmSlots'(1) << aw_sel.slot;
      wr_sq_base_hot_q <= aw_hot;
      wr_sq_hot_q <= aw_hot;
      wr_cq_base_hot_q <= aw_hot;
      wr_cq_hot_q <= aw_hot;
    end
    if (w_fire) begin
      wr_data_q <= axil_req_i.w.data;
      wr_strb_q <= axil_req_i.w.strb;
    end
    if (wr_start) begin
      wr_sel_q <= wr_sel;
      wr_value_q <= (view(
          wr_view_hot_q, wr_slot_hot_q, wr_sq_pick, wr_cq_pick
      ) & ~wr_mask) | (wr_data_q & wr_mask);
    end
  end

  // COMMIT CHECKS
  qsize_t                    wr_sq_size;
  qsize_t                    wr_cq_size;
  logic                      wr_sq_enable;
  logic                      wr_cq_enable;
  qptr_t                     wr_ptr;
  logic                      sq_hit;
  logic                      cq_hit;
  logic                      glb_hit;
  logic                      slot_hit;
  logic                      tm_db_write;
  logic                      tm_db_busy;
  logic                      sq_db_ok;
  logic                      cq_db_ok;
  logic                      sq_db_write;
  logic                      cq_db_write;
  qsize_t                    wr_size;
  logic   [QueueIdWidth-1:0] wr_cq_field;
  logic                      wr_cq_field_ok;
  logic   [             7:0] wr_weight;
  logic   [             7:0] wr_count;

  // The addressed queue's size and enable are read when the write starts, to
  // keep the queue multiplexer off the commit. Only a commit changes them.
  always_ff @(posedge clk_i) begin
    if (wr_start) begin
      wr_sq_size   <= wr_sq_pick.cfg.size;
      wr_cq_size   <= wr_cq_pick.cfg.size;
      wr_sq_enable <= wr_sq_pick.cfg.enable;
      wr_cq_enable <= wr_cq_pick.cfg.enable;
    end
  end

  assign wr_ptr = wr_value_q[QueuePtrWidth-1:0];
  assign sq_hit = commit_q && (wr_sel_q.area == AreaSq);
  assign cq_hit = commit_q && (wr_sel_q.area == AreaCq);
  assign glb_hit = commit_q && (wr_sel_q.area == AreaGlobal);
  assign slot_hit = commit_q && (wr_sel_q.area == AreaSlot) && (wr_sel_q.slot <= LastSwSlot);

  assign sq_db_write = sq_hit && (wr_sel_q.word == WordDoorbell) && wr_sq_enable;
  assign cq_db_write = cq_hit && (wr_sel_q.word == WordDoorbell) && wr_cq_enable;
  assign sq_db_ok = {1'b0, wr_ptr} < wr_sq_size;
  assign cq_db_ok = {1'b0, wr_ptr} < wr_cq_size;

  assign wr_size = (wr_value_q[QueueSizeWidth-1:0] < MinQueueSize) ? MinQueueSize :
                   (wr_value_q[QueueSizeWidth-1:0] > MaxQueueSize) ? MaxQueueSize :
                   wr_value_q[QueueSizeWidth-1:0];
  assign wr_cq_field = wr_value_q[8+:QueueIdWidth];
  assign wr_cq_field_ok = 32'(wr_cq_field) < NumQueues;
  assign wr_weight = (wr_value_q[23:16] == '0) ? 8'd1 : wr_value_q[23:16];
  assign wr_count = (wr_value_q[15:8] == '0) ? 8'd1 : wr_value_q[15:8];

  // The write is committed, so wr_data_q still holds the raw bits for the doorbell.
  assign tm_db_write = slot_hit && (wr_sel_q.word == WordTmDoorbell) && wr_data_q[0] &&
                       wr_strb_q[0];
  assign tm_db_busy = tm_status_i[wr_sel_q.slot].busy;

  // Rejected doorbells go to the log as source ErrSrcRegs.
  always_comb begin
    db_err_valid = (sq_db_write && !sq_db_ok) || (cq_db_write && !cq_db_ok) ||
                   (tm_db_write && tm_db_busy);
    db_err = '0;
    db_err.code = ErrDoorbell;
    db_err.tag_valid = 1'b0;
    db_err.tag = tag_t'(wr_sel_q.index);
    db_err.info = 16'(wr_sel_q.index);
    if (cq_hit) begin
      db_err.tag  = CqTagOffset + tag_t'(wr_sel_q.index);
      db_err.info = CqInfoOffset + 16'(wr_sel_q.index);
    end
    if (slot_hit) begin
      db_err.code = ErrTmBusy;
      db_err.tag  = tag_t'(wr_sel_q.slot);
      db_err.info = 16'(wr_sel_q.slot);
    end
  end

  // TASK MANAGEMENT SLOTS
  // A doorbell reaches recovery in its commit cycle, so a slot whose result lands in
  // the same cycle is still busy and the doorbell is refused. The slot a doorbell
  // targets is decoded when the write starts, which leaves only the busy check
  // between the commit and recovery.
  logic [EscSlot-1:0] tm_db_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_db_target_q <= '0;
    end else if (wr_start) begin
      for (int unsigned t = 0; t < EscSlot; t++) begin
        tm_db_target_q[t] <= (wr_sel.area == AreaSlot) &&
            (wr_sel.slot == slot_t'(t)) && (wr_sel.word == WordTmDoorbell) &&
            wr_data_q[0] && wr_strb_q[0];
      end
    end
  end

  for (genvar t = 0; t < NumTmSlots; t++) begin : gen_slot
    if (t < EscSlot) begin : gen_software
      logic here;

      assign here = slot_hit && (wr_sel_q.slot == slot_t'(t)) && !tm_status_i[t].busy;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_req_q[t] <= '0;
        end else if (here && (wr_sel_q.word == WordTmReq)) begin
          slot_req_q[t].func  <= wr_value_q[7:0];
          slot_req_q[t].lun   <= wr_value_q[15:8];
          slot_req_q[t].sq_id <= wr_value_q[16+:QueueIdWidth];
        end else if (here && (wr_sel_q.word == WordTmCmdId)) begin
          slot_req_q[t].cmd_id <= wr_value_q[CmdIdWidth-1:0];
        end
      end

      assign tm_doorbell_o[t] = commit_q && tm_db_target_q[t] && !tm_status_i[t].busy;
    end else begin : gen_escalation
      assign slot_req_q[t]    = '0;
      assign tm_doorbell_o[t] = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTmSlots; t++) begin
      tm_slot_req_o[t] = slot_req_q[t];
    end
  end

  // INTERRUPT CAUSES
  logic                  fatal_q;
  logic [ NumQueues-1:0] halted_q;
  logic [NumTmSlots-1:0] busy_q;
  logic [NumTmSlots-1:0] busy;
  logic [ NumCauses-1:0] cause_set;
  logic [ NumCauses-1:0] cause_clear;
  logic                  event_irq_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTmSlots; t++) begin
      busy[t] = tm_status_i[t].busy;
    end
  end

  always_comb begin
    cause_set = '0;
    cause_set[CauseError] = log_any;
    cause_set[CauseFatal] = fatal_i && !fatal_q;
    cause_set[CauseHalt] = |(sq_halted_i & ~halted_q);
    cause_set[CauseTm] = |(busy_q & ~busy);
  end

  // Clearing takes the written ones themselves, because the merged value would
  // also carry the set bits of unstrobed bytes and clear them.
  assign cause_clear = (glb_hit && (wr_sel_q.word == WordIntCause)) ?
                       wr_data_q[NumCauses-1:0] & wr_mask[NumCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q     <= 1'b0;
      halted_q    <= '0;
      busy_q      <= '0;
      cause_q     <= '0;
      mask_q      <= '0;
      event_irq_q <= 1'b0;
    end else begin
      fatal_q     <= fatal_i;
      halted_q    <= sq_halted_i;
      busy_q      <= busy;
      cause_q     <= (cause_q & ~cause_clear) | cause_set;
      event_irq_q <= |(cause_q & mask_q);
      if (glb_hit && (wr_sel_q.word == WordIntMask)) begin
        mask_q <= wr_value_q[NumCauses-1:0];
      end
    end
  end

  assign event_irq_o = event_irq_q;

  // GLOBAL REGISTERS
  logic [      TagWidth:0] tag_limit_value;
  logic [DoutSegWidth-1:0] dout_seg_round;
  logic [DoutSegWidth-1:0] dout_seg_value;
  logic [             2:0] grant_limit_value;
  logic                    tm_cq_ok;
  logic [            15:0] tick_value;
  logic [            14:0] tm_timeout_value;

  assign tag_limit_value = (wr_value_q[TagWidth:0] == '0) ? (TagWidth + 1)'(1) :
                           (wr_value_q[TagWidth:0] > MaxTagLimit) ? MaxTagLimit :
                           wr_value_q[TagWidth:0];
  assign dout_seg_round = {wr_value_q[DoutSegWidth-1:3], 3'b0};
  assign dout_seg_value = (dout_seg_round < MinDoutSeg) ? MinDoutSeg :
                          (dout_seg_round > MaxDoutSeg) ? MaxDoutSeg : dout_seg_round;
  assign tm_cq_ok = 32'(wr_value_q[QueueIdWidth-1:0]) < NumQueues;
  assign grant_limit_value = (wr_value_q[2:0] == '0) ? 3'd1 :
                             (wr_value_q[2:0] > MaxGrantLimit) ? MaxGrantLimit : wr_value_q[2:0];
  assign tick_value = (wr_value_q[15:0] < MinTick) ? MinTick : wr_value_q[15:0];
  assign tm_timeout_value = (wr_value_q[14:0] == '0) ? 15'd1 : wr_value_q[14:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_q.enable       <= 1'b0;
      glb_q.tag_limit    <= MaxTagLimit;
      glb_q.max_dout_seg <= ResetDoutSeg;
      glb_q.grant_limit  <= MaxGrantLimit;
      glb_q.tm_cq        <= '0;
      glb_q.tick_cycles  <= ResetTick;
      glb_q.cmd_timeout  <= '0;
      glb_q.tm_timeout   <= ResetTmTimeout;
      idle_q             <= 1'b1;
    end else begin
      idle_q <= sqf_idle_i && tag_idle_i && cpl_idle_i && tm_idle_i;
      if (glb_hit) begin
        case (wr_sel_q.word)
          WordCtrl: glb_q.enable <= wr_value_q[0];
          WordTagLimit: begin
            if (idle_q && !glb_q.enable) begin
              glb_q.tag_limit <= tag_limit_value;
            end
          end
          WordDoutSeg: glb_q.max_dout_seg <= dout_seg_value;
          WordGrantLimit: glb_q.grant_limit <= grant_limit_value;
          WordTmCq: begin
            if (tm_cq_ok) begin
              glb_q.tm_cq <= wr_value_q[QueueIdWidth-1:0];
            end
          end
          WordTick: glb_q.tick_cycles <= tick_value;
          WordCmdTimeout: glb_q.cmd_timeout <= wr_value_q[14:0];
          WordTmTimeout: glb_q.tm_timeout <= tm_timeout_value;
          default: ;
        endcase
      end
    end
  end

  // QUEUE REGISTERS
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    logic sq_here;
    logic cq_here;

    assign sq_here = sq_hit && (wr_sel_q.index == queue_idx_t'(q));
    assign cq_here = cq_hit && (wr_sel_q.index == queue_idx_t'(q));

    // Submission queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_cfg_q[q].base   <= '0;
        sq_cfg_q[q].size   <= MinQueueSize;
        sq_cfg_q[q].enable <= 1'b0;
        sq_cfg_q[q].cq_id  <= '0;
        sq_cfg_q[q].weight <= 8'd1;
      end else if (sq_here) begin
        case (wr_sel_q.word)
          WordBaseLo: if (!sq_cfg_q[q].enable) sq_cfg_q[q].base[31:6] <= wr_value_q[31:6];
          WordBaseHi: if (!sq_cfg_q[q].enable) sq_cfg_q[q].base[63:32] <= wr_value_q;
          WordSize: if (!sq_cfg_q[q].enable) sq_cfg_q[q].size <= wr_size;
          WordQueueCtrl: begin
            sq_cfg_q[q].enable <= wr_value_q[0];
            sq_cfg_q[q].weight <= wr_weight;
            if (!sq_cfg_q[q].enable && wr_cq_field_ok) begin
              sq_cfg_q[q].cq_id <= wr_cq_field;
            end
          end
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_tail_q[q] <= '0;
      end else if (!sq_cfg_q[q].enable) begin
        sq_tail_q[q] <= '0;
      end else if (sq_here && sq_db_write && sq_db_ok) begin
        sq_tail_q[q] <= wr_ptr;
      end
    end

    // Completion queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_cfg_q[q].base           <= '0;
        cq_cfg_q[q].size           <= MinQueueSize;
        cq_cfg_q[q].enable         <= 1'b0;
        cq_cfg_q[q].irq_enable     <= 1'b0;
        cq_cfg_q[q].coalesce_count <= 8'd1;
        cq_cfg_q[q].coalesce_time  <= '0;
      end else if (cq_here) begin
        case (wr_sel_q.word)
          WordBaseLo: if (!cq_cfg_q[q].enable) cq_cfg_q[q].base[31:4] <= wr_value_q[31:4];
          WordBaseHi: if (!cq_cfg_q[q].enable) cq_cfg_q[q].base[63:32] <= wr_value_q;
          WordSize:   if (!cq_cfg_q[q].enable) cq_cfg_q[q].size <= wr_size;
          WordQueueCtrl: begin
            cq_cfg_q[q].enable         <= wr_value_q[0];
            cq_cfg_q[q].irq_enable     <= wr_value_q[1];
            cq_cfg_q[q].coalesce_count <= wr_count;
            cq_cfg_q[q].coalesce_time  <= wr_value_q[31:16];
          end
          default:    ;
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_head_q[q]    <= '0;
        cq_head_wr_q[q] <= 1'b0;
      end else begin
        cq_head_wr_q[q] <= cq_here && cq_db_write && cq_db_ok;
        if (!cq_cfg_q[q].enable) begin
          cq_head_q[q] <= '0;
        end else if (cq_here && cq_db_write && cq_db_ok) begin
          cq_head_q[q] <= wr_ptr;
        end
      end
    end

    // The writer keeps the phase with its own tail, and only the tail is wired out.
    // It is rebuilt here from the tail, which moves by one entry at a time and
    // returns to 0 on a wrap, or when the writer clears it two cycles after the
    // enable falls. The phase is formed in the cycle of the tail it belongs to,
    // because a read that pairs a wrapped tail with the old phase is wrong.
    assign cq_phase[q] = !cq_enable_late_q[q] ||
                         (cq_phase_q[q] != ((cq_tail_i[q] != cq_tail_seen_q[q]) &&
                                            (cq_tail_i[q] == '0)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_phase_q[q]       <= 1'b1;
        cq_tail_seen_q[q]   <= '0;
        cq_enable_seen_q[q] <= 1'b0;
        cq_enable_late_q[q] <= 1'b0;
      end else begin
        cq_phase_q[q]       <= cq_phase[q];
        cq_tail_seen_q[q]   <= cq_tail_i[q];
        cq_enable_seen_q[q] <= cq_cfg_q[q].enable;
        cq_enable_late_q[q] <= cq_enable_seen_q[q];
      end
    end
  end

  // OUTPUTS
  assign glb_cfg_o    = glb_q;
  assign sq_cfg_o     = sq_cfg_q;
  assign cq_cfg_o     = cq_cfg_q;
  assign sq_tail_o    = sq_tail_q;
  assign cq_head_o    = cq_head_q;
  assign cq_head_wr_o = cq_head_wr_q;

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = aw_ready_q;
    axil_rsp_o.w_ready  = w_ready_q;
    axil_rsp_o.b_resp   = AxiRespOkay;
    axil_rsp_o.b_valid  = b_valid_q;
    axil_rsp_o.ar_ready = ar_ready_q;
    axil_rsp_o.r_data   = r_data_q;
    axil_rsp_o.r_resp   = AxiRespOkay;
    axil_rsp_o.r_valid  = r_valid_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  write_queue_hot_a :
  assert property (aw_held_q |-> wr_sq_hot_q == NumQueues'(1) << wr_addr_sel_q.index
                   && wr_sq_base_hot_q == wr_sq_hot_q && wr_cq_hot_q == wr_sq_hot_q
                   && wr_cq_base_hot_q == wr_sq_hot_q);
  write_view_hot_a :
  assert property (aw_held_q |-> wr_view_hot_q == view_decode(
      wr_addr_sel_q.area, wr_addr_sel_q.word
  ) && wr_slot_hot_q == NumTmSlots'(1) << wr_addr_sel_q.slot);
  read_view_hot_a :
  assert property (ar_held_q |-> rd_view_hot_q == view_decode(
      rd_sel_q.area, rd_sel_q.word
  ) && rd_slot_hot_q == NumTmSlots'(1) << rd_sel_q.slot);
  queue_hot_a :
  assert property (ar_held_q |-> rd_sq_hot_q == NumQueues'(1) << rd_sel_q.index
                   && rd_sq_base_hot_q == rd_sq_hot_q && rd_cq_hot_q == rd_sq_hot_q
                   && rd_cq_base_hot_q == rd_sq_hot_q);
  b_stable_a :
  assert property (b_valid_q && !axil_req_i.b_ready |=> b_valid_q);
  r_stable_a :
  assert property (r_valid_q && !axil_req_i.r_ready |=> r_valid_q && $stable(r_data_q));
  one_write_a :
  assert property (aw_ready_q |-> !aw_held_q);
  one_read_a :
  assert property (ar_ready_q |-> !ar_held_q);
  commit_once_a :
  assert property (commit_q |=> !commit_q);
  commit_queue_state_a :
  assert property (commit_q |-> wr_sq_size == sq_cfg_q[wr_sel_q.index].size &&
                   wr_cq_size == cq_cfg_q[wr_sel_q.index].size &&
                   wr_sq_enable == sq_cfg_q[wr_sel_q.index].enable &&
                   wr_cq_enable == cq_cfg_q[wr_sel_q.index].enable);

  // Stored values stay in range
  glb_range_a :
  assert property (glb_q.tag_limit >= 1 && glb_q.tag_limit <= MaxTagLimit &&
                   glb_q.grant_limit >= 1 && glb_q.grant_limit <= MaxGrantLimit &&
                   glb_q.max_dout_seg >= MinDoutSeg && glb_q.max_dout_seg <= MaxDoutSeg &&
                   glb_q.max_dout_seg[2:0] == '0 && 32'(glb_q.tm_cq) < NumQueues);
  tag_limit_held_a :
  assert property (glb_q.enable |=> $stable(glb_q.tag_limit));
  timer_range_a :
  assert property (glb_q.tick_cycles >= MinTick && glb_q.tm_timeout != '0);

  // Slot doorbells
  doorbell_single_a :
  assert property ($onehot0(tm_doorbell_o));
  doorbell_idle_slot_a :
  assert property (tm_doorbell_o != '0 |-> (tm_doorbell_o & busy) == '0);
  doorbell_software_slot_a :
  assert property (!tm_doorbell_o[EscSlot]);
  tm_doorbell_decode_a :
  assert property (tm_doorbell_o == ({NumTmSlots{tm_db_write}} &
                                     (NumTmSlots'(1) << wr_sel_q.slot) & ~busy));
  doorbell_or_refusal_a :
  assert property (tm_db_write |-> (tm_doorbell_o != '0) != (db_err_valid && db_err.code == ErrTmBusy));
  slot_req_held_a :
  assert property (busy_q[0] && busy[0] |-> $stable(tm_slot_req_o[0]));

  // Interrupt causes
  cause_error_a :
  assert property (log_any |=> cause_q[CauseError]);
  cause_fatal_a :
  assert property ($rose(fatal_i) |=> cause_q[CauseFatal]);
  event_irq_a :
  assert property (event_irq_o == $past(|(cause_q & mask_q)));

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_checks
    sq_range_a :
    assert property (sq_cfg_q[q].size >= MinQueueSize && sq_cfg_q[q].size <= MaxQueueSize &&
                     sq_cfg_q[q].weight != '0 && 32'(sq_cfg_q[q].cq_id) < NumQueues &&
                     {1'b0, sq_tail_q[q]} < sq_cfg_q[q].size);
    cq_range_a :
    assert property (cq_cfg_q[q].size >= MinQueueSize && cq_cfg_q[q].size <= MaxQueueSize &&
                     cq_cfg_q[q].coalesce_count != '0 && {1'b0, cq_head_q[q]} < cq_cfg_q[q].size);
    sq_geometry_held_a :
    assert property (sq_cfg_q[q].enable && $past(
        sq_cfg_q[q].enable
    ) |-> $stable(
        sq_cfg_q[q].base
    ) && $stable(
        sq_cfg_q[q].size
    ) && $stable(
        sq_cfg_q[q].cq_id
    ));
    cq_geometry_held_a :
    assert property (cq_cfg_q[q].enable && $past(
        cq_cfg_q[q].enable
    ) |-> $stable(
        cq_cfg_q[q].base
    ) && $stable(
        cq_cfg_q[q].size
    ));
    head_pulse_enabled_a :
    assert property (cq_head_wr_q[q] |-> cq_cfg_q[q].enable);
    sq_tail_idle_a :
    assert property (!sq_cfg_q[q].enable |=> sq_tail_q[q] == '0);
    cq_tail_cleared_a :
    assert property (!cq_enable_late_q[q] |-> cq_tail_i[q] == '0);
  end
`endif

endmodule
