// Register file, event counters and interrupt of the link-layer engine.
module mo_link_regs
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    parameter type axil_req_t = mo_link_pkg::axil_req_t,
    parameter type axil_rsp_t = mo_link_pkg::axil_rsp_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // The protection bits and the byte offset inside a word carry no meaning here.
    // verilator lint_off UNUSEDSIGNAL
    input  axil_req_t    axil_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axil_rsp_t    axil_rsp_o,
    output link_cfg_t    cfg_o,
    output logic         restart_o,
    input  link_status_t status_i,
    input  link_events_t events_i,
    output logic         irq_o
);

  typedef logic [AxilDataWidth-1:0] word_t;
  typedef logic [AxilDataWidth/8-1:0] strb_t;
  typedef logic [AxilAddrWidth-1:0] addr_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [NumCauses-1:0] cause_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);
  localparam int unsigned CounterPageLsb = CounterIndexWidth + 2;
  localparam logic [AxilAddrWidth-1:CounterPageLsb] CounterPage =
      RegCounterBase[AxilAddrWidth-1:CounterPageLsb];
  localparam int unsigned IncrementWidth = 8;  // up to 64 frames and one packet

  // Bit positions in CTRL
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAutoRestart = 1;
  localparam int unsigned CtrlRestart = 2;

  // Field limits
  localparam bytes_t MinPayload = 9'd8;
  localparam bytes_t MaxPayload = 9'd256;
  localparam logic [4:0] MinAfcFrames = 5'd1;
  localparam logic [4:0] MaxAfcFrames = 5'd16;

  function automatic word_t strobe_mask(strb_t strb);
    word_t mask;
    for (int b = 0; b < AxilDataWidth / 8; b++) begin
      mask[b*8+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // Takes the byte count less its three low bits, which are rounded away.
  function automatic bytes_t clamp_payload(logic [BytesWidth-4:0] eighths);
    bytes_t rounded;
    rounded = {eighths, 3'b000};
    if (rounded < MinPayload) begin
      return MinPayload;
    end
    if (rounded > MaxPayload) begin
      return MaxPayload;
    end
    return rounded;
  endfunction

  function automatic logic [4:0] clamp_afc_frames(logic [4:0] value);
    if (value < MinAfcFrames) begin
      return MinAfcFrames;
    end
    if (value > MaxAfcFrames) begin
      return MaxAfcFrames;
    end
    return value;
  endfunction

  function automatic word_t merge(word_t current, word_t data, word_t mask);
    return (current & ~mask) | (data & mask);
  endfunction

  function automatic timer_t clamp_timer(timer_t value);
    return (value == '0) ? timer_t'(1) : value;
  endfunction

  function automatic logic [LimitWidth-1:0] clamp_limit(logic [LimitWidth-1:0] value);
    return (value == '0) ? LimitWidth'(1) : value;
  endfunction

  // SETTINGS
  logic                      enable_q;
  logic                      auto_restart_q;
  bytes_t                    max_payload_q;
  logic     [           4:0] afc_frames_q;
  timer_t                    afc_timer_q;
  timer_t                    afc_refresh_q;
  timer_t                    nac_timer_q;
  timer_t                    replay_timer_q;
  timer_t                    init_timer_q;
  logic     [LimitWidth-1:0] replay_limit_q;
  cause_t                    cause_q;
  cause_t                    int_enable_q;
  counter_t                  counter_q      [NumCounters];
  logic                      restart_q;
  logic                      irq_q;

  // READ VIEW
  function automatic word_t read_view(addr_t addr);
    word_t value;
    value = '0;
    case (addr)
      RegId: value = LinkIdValue;
      RegVersion: value = LinkVersionValue;
      RegCtrl: value = word_t'({auto_restart_q, enable_q});
      RegMaxPayload: value = word_t'(max_payload_q);
      RegAfcFrames: value = word_t'(afc_frames_q);
      RegAfcTimer: value = word_t'(afc_timer_q);
      RegAfcRefresh: value = word_t'(afc_refresh_q);
      RegNacTimer: value = word_t'(nac_timer_q);
      RegReplayTimer: value = word_t'(replay_timer_q);
      RegInitTimer: value = word_t'(init_timer_q);
      RegReplayLimit: value = word_t'(replay_limit_q);
      RegStatus: begin
        value[1:0]   = status_i.state;
        value[6:4]   = status_i.down_cause;
        value[15:8]  = status_i.unacked;
        value[23:16] = status_i.table_count;
        value[27:24] = status_i.replays_no_progress;
      end
      RegCredit: value = {status_i.credit_limit, status_i.credit_left};
      RegSeq: value = word_t'({status_i.expected_seq, status_i.oldest_seq, status_i.next_seq});
      RegPeer: value = word_t'(status_i.peer_buf_size);
      RegIntCause: value = word_t'(cause_q);
      RegIntEnable: value = word_t'(int_enable_q);
      default: begin
        if (addr[AxilAddrWidth-1:CounterPageLsb] == CounterPage) begin
          value = counter_q[addr[CounterPageLsb-1:2]];
        end
      end
    endcase
    return value;
  endfunction

  // READ CHANNEL
  logic  ar_ready_q;
  logic  ar_held_q;
  logic  r_valid_q;
  addr_t rd_addr_q;
  word_t r_data_q;
  logic  ar_fire;
  logic  r_fire;
  logic  rd_go;
  logic  ar_held_d;

  assign ar_fire   = axil_req_i.ar_valid && ar_ready_q;
  assign r_fire    = r_valid_q && axil_req_i.r_ready;
  assign rd_go     = ar_held_q && !r_valid_q;
  assign ar_held_d = (ar_held_q && !r_fire) || ar_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      ar_held_q  <= 1'b0;
      r_valid_q  <= 1'b0;
    end else begin
      ar_ready_q <= !ar_held_d;
      ar_held_q  <= ar_held_d;
      if (rd_go) begin
        r_valid_q <= 1'b1;
      end else if (r_fire) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      rd_addr_q <= {axil_req_i.ar.addr[AxilAddrWidth-1:2], 2'b00};
    end
    if (rd_go) begin
      r_data_q <= read_view(rd_addr_q);
    end
  end

  // WRITE CHANNEL
  logic  aw_ready_q;
  logic  w_ready_q;
  logic  aw_held_q;
  logic  w_held_q;
  logic  b_valid_q;
  addr_t wr_addr_q;
  word_t wr_data_q;
  strb_t wr_strb_q;
  logic  aw_fire;
  logic  w_fire;
  logic  b_fire;
  logic  wr_go;
  logic  aw_held_d;
  logic  w_held_d;
  word_t wr_mask;
  logic  cfg_write;

  assign aw_fire   = axil_req_i.aw_valid && aw_ready_q;
  assign w_fire    = axil_req_i.w_valid && w_ready_q;
  assign b_fire    = b_valid_q && axil_req_i.b_ready;
  assign wr_go     = aw_held_q && w_held_q && !b_valid_q;
  assign aw_held_d = (aw_held_q && !b_fire) || aw_fire;
  assign w_held_d  = (w_held_q && !b_fire) || w_fire;
  assign wr_mask   = strobe_mask(wr_strb_q);
  assign cfg_write = wr_go && !enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      aw_held_q  <= 1'b0;
      w_held_q   <= 1'b0;
      b_valid_q  <= 1'b0;
    end else begin
      aw_ready_q <= !aw_held_d;
      w_ready_q  <= !w_held_d;
      aw_held_q  <= aw_held_d;
      w_held_q   <= w_held_d;
      if (wr_go) begin
        b_valid_q <= 1'b1;
      end else if (b_fire) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      wr_addr_q <= {axil_req_i.aw.addr[AxilAddrWidth-1:2], 2'b00};
    end
    if (w_fire) begin
      wr_data_q <= axil_req_i.w.data;
      wr_strb_q <= axil_req_i.w.strb;
    end
  end

  // CONTROL AND CONFIGURATION
  // Strobed bytes replace those of the current value, and the field limits
  // apply to the result.
  logic   [           2:0] ctrl_value;
  logic   [BytesWidth-4:0] payload_eighths;
  logic   [           4:0] afc_frames_value;
  timer_t                  afc_timer_value;
  timer_t                  afc_refresh_value;
  timer_t                  nac_timer_value;
  timer_t                  replay_timer_value;
  timer_t                  init_timer_value;
  logic   [LimitWidth-1:0] replay_limit_value;
  cause_t                  int_enable_value;
  cause_t                  int_cause_value;

  assign ctrl_value = 3'(merge(word_t'({auto_restart_q, enable_q}), wr_data_q, wr_mask));
  assign payload_eighths = (BytesWidth - 3)'(merge(
      word_t'(max_payload_q), wr_data_q, wr_mask
  ) >> 3);
  assign afc_frames_value = 5'(merge(word_t'(afc_frames_q), wr_data_q, wr_mask));
  assign afc_timer_value = TimerWidth'(merge(word_t'(afc_timer_q), wr_data_q, wr_mask));
  assign afc_refresh_value = TimerWidth'(merge(word_t'(afc_refresh_q), wr_data_q, wr_mask));
  assign nac_timer_value = TimerWidth'(merge(word_t'(nac_timer_q), wr_data_q, wr_mask));
  assign replay_timer_value = TimerWidth'(merge(word_t'(replay_timer_q), wr_data_q, wr_mask));
  assign init_timer_value = TimerWidth'(merge(word_t'(init_timer_q), wr_data_q, wr_mask));
  assign replay_limit_value = LimitWidth'(merge(word_t'(replay_limit_q), wr_data_q, wr_mask));
  assign int_enable_value = NumCauses'(merge(word_t'(int_enable_q), wr_data_q, wr_mask));
  assign int_cause_value = NumCauses'(wr_data_q & wr_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      auto_restart_q <= 1'b0;
      restart_q      <= 1'b0;
      max_payload_q  <= MaxPayloadReset;
      afc_frames_q   <= AfcFramesReset;
      afc_timer_q    <= AfcTimerReset;
      afc_refresh_q  <= AfcRefreshReset;
      nac_timer_q    <= NacTimerReset;
      replay_timer_q <= ReplayTimerReset;
      init_timer_q   <= InitTimerReset;
      replay_limit_q <= ReplayLimitReset;
      int_enable_q   <= '0;
    end else begin
      restart_q <= 1'b0;
      if (wr_go && wr_addr_q == RegCtrl) begin
        enable_q       <= ctrl_value[CtrlEnable];
        auto_restart_q <= ctrl_value[CtrlAutoRestart];
        restart_q      <= ctrl_value[CtrlRestart] && ctrl_value[CtrlEnable];
      end
      if (wr_go && wr_addr_q == RegIntEnable) begin
        int_enable_q <= int_enable_value;
      end
      if (cfg_write) begin
        case (wr_addr_q)
          RegMaxPayload:  max_payload_q <= clamp_payload(payload_eighths);
          RegAfcFrames:   afc_frames_q <= clamp_afc_frames(afc_frames_value);
          RegAfcTimer:    afc_timer_q <= clamp_timer(afc_timer_value);
          RegAfcRefresh:  afc_refresh_q <= clamp_timer(afc_refresh_value);
          RegNacTimer:    nac_timer_q <= clamp_timer(nac_timer_value);
          RegReplayTimer: replay_timer_q <= clamp_timer(replay_timer_value);
          RegInitTimer:   init_timer_q <= clamp_timer(init_timer_value);
          RegReplayLimit: replay_limit_q <= clamp_limit(replay_limit_value);
          default:        ;
        endcase
      end
    end
  end

  // EVENTS
  // Events are registered before they are counted, so a counter stage holds
  // only its own 32-bit add.
  // The discard fields are summed into registers of their own.
  // verilator lint_off UNUSEDSIGNAL
  link_events_t                      events_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         [IncrementWidth-1:0] tx_discards_q;
  logic         [               1:0] rx_discards_q;
  logic         [IncrementWidth-1:0] increment     [NumCounters];
  cause_t                            cause_set;
  cause_t                            cause_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q      <= '0;
      tx_discards_q <= '0;
      rx_discards_q <= '0;
    end else begin
      events_q <= events_i;
      tx_discards_q <= IncrementWidth'(events_i.tx_discard_frames) +
          IncrementWidth'(events_i.tx_discard_packet);
      rx_discards_q <= 2'(events_i.rx_discard_frame) + 2'(events_i.rx_discard_tail)
          + 2'(events_i.rx_discard_packet);
    end
  end

  always_comb begin
    increment[CntFramesSent]     = IncrementWidth'(events_q.frame_sent);
    increment[CntFramesReplayed] = IncrementWidth'(events_q.frame_replayed);
    increment[CntReplays]        = IncrementWidth'(events_q.replay_start);
    increment[CntFramesReceived] = IncrementWidth'(events_q.frame_committed);
    increment[CntCrcErrors]      = IncrementWidth'(events_q.crc_error);
    increment[CntFrameErrors]    = IncrementWidth'(events_q.frame_error);
    increment[CntSeqErrors]      = IncrementWidth'(events_q.seq_error);
    increment[CntDuplicates]     = IncrementWidth'(events_q.duplicate);
    increment[CntCtrlErrors]     = IncrementWidth'(events_q.ctrl_error);
    increment[CntNacsSent]       = IncrementWidth'(events_q.nac_sent);
    increment[CntNacsReceived]   = IncrementWidth'(events_q.nac_received);
    increment[CntAfcsSent]       = IncrementWidth'(events_q.afc_sent);
    increment[CntAfcsReceived]   = IncrementWidth'(events_q.afc_received);
    increment[CntProtocolErrors] = IncrementWidth'(events_q.protocol_error);
    increment[CntTxDiscards]     = tx_discards_q;
    increment[CntRxDiscards]     = IncrementWidth'(rx_discards_q);
  end

  // COUNTERS
  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[c] <= '0;
      end else if (increment[c] != '0) begin
        counter_q[c] <= counter_q[c] + CounterWidth'(increment[c]);
      end
    end
  end

  // INTERRUPT
  always_comb begin
    cause_set = '0;
    cause_set[CauseInit] = events_q.link_init;
    cause_set[CauseUp] = events_q.link_up;
    cause_set[CauseDown] = events_q.link_down;
    cause_set[CauseRxError] = events_q.crc_error || events_q.frame_error || events_q.seq_error;
    cause_set[CauseCtrlError] = events_q.ctrl_error;
    cause_set[CauseReplay] = events_q.replay_start;
    cause_set[CauseProtocol] = events_q.protocol_error;
    cause_set[CauseDiscard] = (tx_discards_q != '0) || (rx_discards_q != '0);
  end

  assign cause_clear = (wr_go && wr_addr_q == RegIntCause) ? int_cause_value : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      cause_q <= (cause_q & ~cause_clear) | cause_set;
      irq_q   <= |(cause_q & int_enable_q);
    end
  end

  // OUTPUTS
  always_comb begin
    cfg_o = '0;
    cfg_o.enable = enable_q;
    cfg_o.auto_restart = auto_restart_q;
    cfg_o.max_payload = max_payload_q;
    cfg_o.afc_frames = afc_frames_q;
    cfg_o.afc_timer = afc_timer_q;
    cfg_o.afc_refresh = afc_refresh_q;
    cfg_o.nac_timer = nac_timer_q;
    cfg_o.replay_timer = replay_timer_q;
    cfg_o.init_timer = init_timer_q;
    cfg_o.replay_limit = replay_limit_q;
  end

  assign restart_o = restart_q;
  assign irq_o = irq_q;

  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = aw_ready_q;
    axil_rsp_o.w_ready = w_ready_q;
    axil_rsp_o.b_valid = b_valid_q;
    axil_rsp_o.b_resp = RespOkay;
    axil_rsp_o.ar_ready = ar_ready_q;
    axil_rsp_o.r_valid = r_valid_q;
    axil_rsp_o.r_data = r_data_q;
    axil_rsp_o.r_resp = RespOkay;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  b_hold_a :
  assert property (b_valid_q && !axil_req_i.b_ready |=> b_valid_q);
  r_hold_a :
  assert property (r_valid_q && !axil_req_i.r_ready |=> r_valid_q && $stable(r_data_q));
  one_write_a :
  assert property (wr_go |=> !wr_go);
  aw_ready_idle_a :
  assert property (aw_ready_q |-> !aw_held_q);
  ar_ready_idle_a :
  assert property (ar_ready_q |-> !ar_held_q);

  // Settings stay in range and hold while enabled
  payload_range_a :
  assert property (max_payload_q >= MinPayload && max_payload_q <= MaxPayload &&
                   max_payload_q[2:0] == '0);
  afc_frames_range_a :
  assert property (afc_frames_q >= MinAfcFrames && afc_frames_q <= MaxAfcFrames);
  timer_range_a :
  assert property (afc_timer_q != '0 && afc_refresh_q != '0 && nac_timer_q != '0 &&
                   replay_timer_q != '0 && init_timer_q != '0 && replay_limit_q != '0);
  cfg_held_a :
  assert property (cfg_o.enable |=> $stable(
      cfg_o.max_payload
  ) && $stable(
      cfg_o.afc_frames
  ) && $stable(
      cfg_o.afc_timer
  ) && $stable(
      cfg_o.afc_refresh
  ) && $stable(
      cfg_o.nac_timer
  ) && $stable(
      cfg_o.replay_timer
  ) && $stable(
      cfg_o.init_timer
  ) && $stable(
      cfg_o.replay_limit
  ));
  restart_enabled_a :
  assert property (restart_o |-> cfg_o.enable);

  // Interrupt
  irq_a :
  assert property (irq_o == $past(|(cause_q & int_enable_q)));
  cause_sticky_a :
  assert property (cause_set != '0 |=> (cause_q & $past(cause_set)) == $past(cause_set));

  // Status fields from the units
  status_table_a :
  assert property (32'(status_i.table_count) <= Cfg.TableDepth &&
                   32'(status_i.unacked) <= Cfg.TableDepth);
  status_state_a :
  assert property (status_i.state inside {LinkDown, LinkInit, LinkUp});
`endif

endmodule
