// Link state, bring-up handshake and the scheduling of control words.
module mo_link_ctl
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Frame size and replay settings belong to the framer and the sender.
    // verilator lint_off UNUSEDSIGNAL
    input  link_cfg_t    cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         restart_i,
    output link_state_e  state_o,
    output logic         session_o,
    output logic         down_o,
    output logic         session_afc_o,
    output down_cause_e  down_cause_o,
    output credit_t      peer_buf_size_o,
    output logic         afc_echoed_o,
    // The acknowledged number and the limit are the sender's.
    // verilator lint_off UNUSEDSIGNAL
    input  rx_ctrl_t     rx_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         commit_i,
    input  logic         frame_bad_i,
    input  logic         duplicate_i,
    input  seq_t         expected_seq_i,
    input  credit_t      credit_limit_i,
    input  logic         credit_rise_i,
    output ctrl_req_t    ctrl_req_o,
    input  logic         init_sent_i,
    input  logic         init_accepted_i,
    input  logic         nac_sent_i,
    input  logic         afc_sent_i,
    input  logic         tx_busy_i,
    input  logic         protocol_error_i,
    input  logic         replay_limit_i,
    output link_events_t events_o
);

  localparam credit_t BufSize = credit_t'(Cfg.BufWords);
  localparam logic [4:0] MaxAfcFrames = 5'd16;
  localparam timer_t TimerLast = timer_t'(1);

  // LINK STATE
  link_state_e state_q;
  link_state_e state_d;
  down_cause_e down_cause_q;
  down_cause_e down_cause;
  logic        in_down;
  logic        in_init;
  logic        in_up;
  logic        enable_q;  // cfg_i.enable of the previous cycle
  logic        start_q;  // Init wanted, waits for the sender
  logic        start_set;
  logic        init_go;
  logic        up_go;
  logic        go_down;
  logic        enter_init;
  logic        enter_up;
  logic        session_q;
  logic        down_q;
  logic        up_q;

  assign in_down = (state_q == LinkDown);
  assign in_init = (state_q == LinkInit);
  assign in_up   = (state_q == LinkUp);

  // PHASES
  phase_t phase_q;  // own Init phase
  phase_t peer_phase_q;  // phase of the peer heard
  logic   echo_ours;
  logic   peer_same;
  logic   peer_restart;

  assign echo_ours = (rx_ctrl_i.echo == phase_q);
  assign peer_same = (rx_ctrl_i.phase == peer_phase_q);
  assign peer_restart = in_up && rx_ctrl_i.init && (!rx_ctrl_i.heard || !peer_same);

  // Down causes
  always_comb begin
    down_cause = DownNone;
    if (!cfg_i.enable) begin
      down_cause = DownDisabled;
    end else if (peer_restart) begin
      down_cause = DownPeer;
    end else if (replay_limit_i) begin
      down_cause = DownReplay;
    end else if (protocol_error_i) begin
      down_cause = DownProtocol;
    end
  end

  assign go_down = !in_down && (down_cause != DownNone);

  // Start requests
  // Init waits until the sender has finished the frame it was sending, and
  // never starts in the cycle after the down pulse, because busy only then
  // reflects the flush.
  assign start_set = (cfg_i.enable && !enable_q) || (restart_i && in_down) ||
      (go_down && cfg_i.auto_restart);
  assign init_go = in_down && start_q && cfg_i.enable && !down_q && !tx_busy_i;

  // Bring-up
  logic heard_q;
  logic init_out_q;  // first INIT of this phase accepted by the PHY
  logic [2:0] init_queued_q;  // INITs taken by the sender, not yet accepted
  logic [2:0] init_older_q;  // of those, INITs taken in an earlier phase
  logic first_out;
  logic listen_q;  // quiet time over, peer INITs may be heard
  logic hear;
  logic hear_new;  // first INIT of the peer, or one of a new peer phase
  logic session_afc_q;

  assign first_out = in_init && init_accepted_i && init_older_q == '0 && !init_out_q;
  assign hear = in_init && rx_ctrl_i.init && listen_q;
  assign hear_new = hear && (!heard_q || !peer_same);
  assign up_go = in_init && echo_ours &&
      ((hear && rx_ctrl_i.heard) || (rx_ctrl_i.afc && session_afc_q));

  assign enter_init = init_go;
  assign enter_up = up_go && !go_down;

  always_comb begin
    state_d = state_q;
    case (state_q)
      LinkDown: begin
        if (init_go) begin
          state_d = LinkInit;
        end
      end
      LinkInit: begin
        if (go_down) begin
          state_d = LinkDown;
        end else if (up_go) begin
          state_d = LinkUp;
        end
      end
      LinkUp: begin
        if (go_down) begin
          state_d = LinkDown;
        end
      end
      default: state_d = LinkDown;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LinkDown;
      down_cause_q  <= DownNone;
      enable_q      <= 1'b0;
      start_q       <= 1'b0;
      session_q     <= 1'b0;
      down_q        <= 1'b0;
      up_q          <= 1'b0;
      heard_q       <= 1'b0;
      init_out_q    <= 1'b0;
      phase_q       <= '0;
      peer_phase_q  <= '0;
      init_queued_q <= '0;
      init_older_q  <= '0;
      session_afc_q <= 1'b0;
    end else begin
      init_queued_q <= init_queued_q + 3'(init_sent_i) - 3'(init_accepted_i);

      // An INIT of an earlier phase can still wait at the PHY, so only an
      // acceptance past those counts as this phase's first INIT.
      if (enter_init) begin
        init_older_q <= init_queued_q - 3'(init_accepted_i);
      end else if (init_accepted_i && init_older_q != '0) begin
        init_older_q <= init_older_q - 1'b1;
      end

      state_q   <= state_d;
      enable_q  <= cfg_i.enable;
      start_q   <= cfg_i.enable && (start_q || start_set) && !init_go;
      session_q <= enter_init;
      down_q    <= go_down;
      up_q      <= enter_up;
      if (go_down) begin
        down_cause_q <= down_cause;
      end

      if (enter_init) begin
        phase_q <= phase_q + 1'b1;
      end
      if (hear_new) begin
        peer_phase_q <= rx_ctrl_i.phase;
      end

      if (enter_init || go_down) begin
        heard_q    <= 1'b0;
        init_out_q <= 1'b0;
      end else begin
        if (hear) begin
          heard_q <= 1'b1;
        end
        if (first_out) begin
          init_out_q <= 1'b1;
        end
      end

      session_afc_q <= (state_d == LinkUp) ||
          ((state_d == LinkInit) && !enter_init && (heard_q || hear));
    end
  end

  // QUIET TIME
  // After a reset of both ends the phase starts again at 1, so a word from
  // before the reset can echo it. A peer INIT is heard only if it reached the
  // PHY receive port INIT_TIMER or more cycles after our first INIT of the
  // phase was accepted, so listen follows the count by the receiver's depth.
  timer_t       quiet_count_q;
  logic   [1:0] quiet_tail_q;
  logic         quiet_last;

  assign quiet_last = init_out_q && (quiet_count_q == TimerLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
      quiet_tail_q  <= '0;
      listen_q      <= 1'b0;
    end else if (enter_init || go_down) begin
      quiet_count_q <= '0;
      quiet_tail_q  <= '0;
      listen_q      <= 1'b0;
    end else begin
      if (first_out) begin
        quiet_count_q <= cfg_i.init_timer;
      end else if (quiet_count_q != '0) begin
        quiet_count_q <= quiet_count_q - 1'b1;
      end
      quiet_tail_q <= {quiet_tail_q[0], quiet_last};
      listen_q     <= listen_q || quiet_tail_q[1];
    end
  end

  // PEER BUFFER SIZE
  credit_t peer_buf_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_buf_size_q <= '0;
    end else if (rx_ctrl_i.init && !in_down) begin
      peer_buf_size_q <= rx_ctrl_i.buf_size;
    end
  end

  // INIT SCHEDULE
  logic   init_pending_q;
  timer_t init_count_q;
  logic   init_due;

  assign init_due = in_init && (init_count_q == TimerLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pending_q <= 1'b0;
      init_count_q   <= '0;
    end else if (enter_init) begin
      init_pending_q <= 1'b1;
      init_count_q   <= '0;
    end else if (!in_init || go_down || up_go) begin
      init_pending_q <= 1'b0;
      init_count_q   <= '0;
    end else begin
      // A peer heard first, or in a new phase, gets a flagged INIT at once.
      init_pending_q <= (init_pending_q && !init_sent_i) || init_due || hear_new;
      if (init_sent_i) begin
        init_count_q <= cfg_i.init_timer;
      end else if (init_count_q != '0) begin
        init_count_q <= init_count_q - 1'b1;
      end
    end
  end

  // NAC SCHEDULE
  logic   nac_pending_q;
  logic   nac_outstanding_q;
  timer_t nac_count_q;
  logic   nac_start;
  logic   nac_due;

  // A frame in error in the same cycle as a commit counts as the later event.
  assign nac_start = frame_bad_i && (!nac_outstanding_q || commit_i);
  assign nac_due   = nac_outstanding_q && !commit_i && (nac_count_q == TimerLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nac_pending_q     <= 1'b0;
      nac_outstanding_q <= 1'b0;
      nac_count_q       <= '0;
    end else if (!in_up || go_down) begin
      nac_pending_q     <= 1'b0;
      nac_outstanding_q <= 1'b0;
      nac_count_q       <= '0;
    end else begin
      nac_pending_q <= nac_start || nac_due || (nac_pending_q && !nac_sent_i && !commit_i);
      nac_outstanding_q <= nac_start || (nac_outstanding_q && !commit_i);
      if (commit_i) begin
        nac_count_q <= '0;
      end else if (nac_sent_i && nac_outstanding_q) begin
        nac_count_q <= cfg_i.nac_timer;
      end else if (nac_count_q != '0) begin
        nac_count_q <= nac_count_q - 1'b1;
      end
    end
  end

  // AFC SCHEDULE
  logic         afc_pending_q;
  logic   [4:0] afc_frames_q;  // commits since the last AFC
  logic         unreported_q;  // commit or credit rise not yet in an AFC
  timer_t       afc_count_q;
  timer_t       refresh_count_q;
  logic         report_event;
  logic         frames_due;
  logic         timer_due;
  logic         refresh_due;
  logic         afc_set;

  assign report_event = commit_i || credit_rise_i;

  // Level reasons are masked in the cycle an AFC is taken, because that AFC
  // already carries them. Commits and credit rises of that cycle may not yet
  // be in its fields, so they stay unreported.
  assign frames_due = !afc_sent_i && (afc_frames_q >= cfg_i.afc_frames);
  assign timer_due = !afc_sent_i && unreported_q && (afc_count_q == TimerLast);
  assign refresh_due = !afc_sent_i && (refresh_count_q == TimerLast);
  assign afc_set = duplicate_i || (rx_ctrl_i.init && rx_ctrl_i.heard && peer_same && echo_ours) ||
      frames_due || timer_due || refresh_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      afc_pending_q   <= 1'b0;
      afc_frames_q    <= '0;
      unreported_q    <= 1'b0;
      afc_count_q     <= '0;
      refresh_count_q <= '0;
    end else if (enter_up) begin
      afc_pending_q   <= 1'b1;
      afc_frames_q    <= '0;
      unreported_q    <= 1'b0;
      afc_count_q     <= '0;
      refresh_count_q <= '0;
    end else if (!in_up || go_down) begin
      afc_pending_q   <= 1'b0;
      afc_frames_q    <= '0;
      unreported_q    <= 1'b0;
      afc_count_q     <= '0;
      refresh_count_q <= '0;
    end else begin
      afc_pending_q <= afc_set || (afc_pending_q && !afc_sent_i);

      if (afc_sent_i) begin
        afc_frames_q <= {4'd0, commit_i};
      end else if (commit_i && afc_frames_q != MaxAfcFrames) begin
        afc_frames_q <= afc_frames_q + 1'b1;
      end

      // The AFC timer runs from the oldest event not yet reported.
      unreported_q <= report_event || (unreported_q && !afc_sent_i);
      if (report_event && (!unreported_q || afc_sent_i)) begin
        afc_count_q <= cfg_i.afc_timer;
      end else if (afc_sent_i) begin
        afc_count_q <= '0;
      end else if (afc_count_q != '0) begin
        afc_count_q <= afc_count_q - 1'b1;
      end

      if (afc_sent_i) begin
        refresh_count_q <= cfg_i.afc_refresh;
      end else if (refresh_count_q != '0) begin
        refresh_count_q <= refresh_count_q - 1'b1;
      end
    end
  end

  // OUTPUTS
  assign state_o = state_q;
  assign session_o = session_q;
  assign down_o = down_q;
  assign session_afc_o = session_afc_q;
  assign down_cause_o = down_cause_q;
  assign peer_buf_size_o = peer_buf_size_q;

  // The sender takes an AFC of the session only when it echoes our phase.
  assign afc_echoed_o = rx_ctrl_i.afc && echo_ours;

  always_comb begin
    ctrl_req_o = '0;
    ctrl_req_o.init = init_pending_q;
    ctrl_req_o.nac = nac_pending_q;
    ctrl_req_o.afc = afc_pending_q;
    ctrl_req_o.heard = heard_q;
    ctrl_req_o.buf_size = BufSize;
    ctrl_req_o.nac_seq = expected_seq_i;
    ctrl_req_o.afc_seq = expected_seq_i - 1'b1;
    ctrl_req_o.afc_limit = credit_limit_i;
    ctrl_req_o.phase = phase_q;
    ctrl_req_o.echo = peer_phase_q;
  end

  always_comb begin
    events_o = '0;
    events_o.link_init = session_q;
    events_o.link_up = up_q;
    events_o.link_down = down_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // State changes
  state_legal_a :
  assert property (state_q inside {LinkDown, LinkInit, LinkUp});
  session_pulse_a :
  assert property (session_o == (state_o == LinkInit && $past(state_o) != LinkInit));
  down_pulse_a :
  assert property (down_o == (state_o == LinkDown && $past(state_o) != LinkDown));
  up_event_a :
  assert property (events_o.link_up == (state_o == LinkUp && $past(state_o) != LinkUp));
  no_down_to_up_a :
  assert property (state_o == LinkDown |=> state_o != LinkUp);
  no_up_to_init_a :
  assert property (state_o == LinkUp |=> state_o != LinkInit);
  no_init_after_down_a :
  assert property (down_o |=> state_o == LinkDown);
  init_sender_idle_a :
  assert property (in_down && state_d == LinkInit |-> !tx_busy_i && cfg_i.enable);
  disabled_goes_down_a :
  assert property (state_o != LinkDown && !cfg_i.enable |=> state_o == LinkDown);
  down_cause_set_a :
  assert property (down_o |-> down_cause_o != DownNone);
  session_afc_a :
  assert property (session_afc_o == (in_up || (in_init && heard_q)));

  // Phases
  phase_step_a :
  assert property (session_o |-> phase_q == $past(phase_q) + 1'b1);
  phase_held_a :
  assert property (!session_o |-> $stable(phase_q));
  up_echoes_phase_a :
  assert property (in_init && state_d == LinkUp |-> rx_ctrl_i.echo == phase_q);
  up_after_heard_a :
  assert property (in_init && state_d == LinkUp |-> heard_q || hear);
  peer_phase_kept_a :
  assert property (hear_new |=> peer_phase_q == $past(rx_ctrl_i.phase));
  peer_restart_down_a :
  assert property (in_up && rx_ctrl_i.init && rx_ctrl_i.phase != peer_phase_q |=>
                   state_o == LinkDown);
  new_peer_init_a :
  assert property (hear_new && !go_down && !up_go |=> ctrl_req_o.init);
  afc_echo_gate_a :
  assert property (afc_echoed_o |-> rx_ctrl_i.afc && rx_ctrl_i.echo == phase_q);
  up_answer_a :
  assert property (in_up && !go_down && rx_ctrl_i.init && rx_ctrl_i.heard && peer_same &&
                   echo_ours |=> ctrl_req_o.afc);

  // Requests
  init_request_state_a :
  assert property (ctrl_req_o.init |-> in_init);
  nac_request_state_a :
  assert property (ctrl_req_o.nac |-> in_up);
  afc_request_state_a :
  assert property (ctrl_req_o.afc |-> in_up);
  first_init_unheard_a :
  assert property (ctrl_req_o.init && !init_out_q |-> !ctrl_req_o.heard);
  heard_after_first_init_a :
  assert property (heard_q |-> init_out_q || in_up);
  nac_needs_outstanding_a :
  assert property (nac_pending_q |-> nac_outstanding_q);
  up_sends_afc_a :
  assert property (session_o |-> !ctrl_req_o.afc && !ctrl_req_o.nac);
  going_up_afc_a :
  assert property (events_o.link_up |-> ctrl_req_o.afc);
  afc_frames_due_a :
  assert property (in_up && !go_down && afc_frames_q >= cfg_i.afc_frames |=>
                   ctrl_req_o.afc || $past(
      afc_sent_i
  ));

  // Quiet time
  // The age counts cycles since our first INIT of the phase was accepted, and
  // a word reaches rx_ctrl_i three cycles after the PHY receive port.
  localparam int unsigned AgeMax = 32'h0002_0000;
  int unsigned quiet_age;
  logic        quiet_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_age <= 0;
    end else if (enter_init || go_down) begin
      quiet_age <= 0;
    end else if (first_out) begin
      quiet_age <= 1;
    end else if (quiet_age != 0 && quiet_age < AgeMax) begin
      quiet_age <= quiet_age + 1;
    end
  end

  assign quiet_over = init_out_q && quiet_age >= 32'(cfg_i.init_timer) + 32'd3;

  quiet_not_heard_a :
  assert property (in_init && rx_ctrl_i.init && !quiet_over |-> !hear);
  quiet_over_heard_a :
  assert property (in_init && rx_ctrl_i.init && quiet_over |-> hear);
  quiet_stays_init_a :
  assert property (in_init && !quiet_over |-> !heard_q && !session_afc_o && state_d != LinkUp);
  quiet_starts_a :
  assert property (first_out && !go_down |=> quiet_count_q == $past(cfg_i.init_timer));
`endif

endmodule
