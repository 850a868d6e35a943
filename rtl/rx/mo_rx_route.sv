// Receive routing of buffered beats to the DMA, with answer and task management release.
module mo_rx_route
  import mo_pkg::*;
  import mo_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Packet decisions
    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  rx_cmd_t cmd_i,

    // Buffered beats
    input  logic     beat_valid_i,
    output logic     beat_ready_o,
    input  rx_beat_t beat_i,

    // DMA channels
    output logic       hdr_valid_o,
    input  logic       hdr_ready_i,
    output din_hdr_t   hdr_o,
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output link_beat_t out_o,
    input  logic       out_last_taken_i,

    // Answers and errors
    output logic     answer_valid_o,
    output answer_t  answer_o,
    output logic     tm_resp_valid_o,
    output tm_resp_t tm_resp_o,
    output logic     tm_done_o,
    output logic     late_o,
    output logic     err_valid_o,
    output err_ev_t  err_o
);

  localparam logic [2:0] PayloadBeat = 3'(HeaderBeats);
  localparam logic [LinkKeepWidth-1:0] FullKeep = '1;
  localparam logic [1:0] AnswerGap = 2'd3;

  // PACKET STATE
  logic                         busy_q;
  logic                         pad_q;
  logic    [BeatCountWidth-1:0] beats_plus_one_q;  // beats taken plus one
  logic    [BeatCountWidth-1:0] beats_plus_two_q;  // beats taken plus two
  logic                         rem_last_q;  // one beat left
  logic                         rem_zero_q;  // every expected beat seen
  logic    [               2:0] hdr_beat_q;

  logic                         first;
  logic                         last_seen;
  logic                         zero_seen;
  logic                         last_cur;
  logic                         zero_cur;
  logic    [               2:0] hdr_beat_cur;
  logic                         route;
  logic                         hdr_push;
  logic                         early;
  logic                         ending_answer;
  logic                         ending_tm;
  logic                         go;
  logic                         pad_go;
  logic                         start_pad;
  logic                         done;
  logic                         malformed;
  logic                         cut_data;
  logic                         push_last;

  // ANSWER RELEASE
  logic                         ans_hold_q;
  answer_t                      ans_q;
  logic    [               1:0] ans_wait_q;  // last beats ahead of the answer in the output slice
  logic    [               1:0] lasts_q;  // last beats in the output slice
  logic    [               1:0] lasts_next;
  logic    [               1:0] gap_q;
  logic                         ans_load;
  logic                         fire;

  assign first = !busy_q;

  // The beats are counted up and compared with the total, so no subtraction
  // from the command waits behind the first-beat select.
  assign last_seen = beats_plus_two_q == cmd_i.total_beats;
  assign zero_seen = beats_plus_one_q == cmd_i.total_beats;
  assign last_cur = !first && rem_last_q;
  assign zero_cur = !first && rem_zero_q;
  assign hdr_beat_cur = first ? '0 : hdr_beat_q;

  assign route = !zero_cur && (cmd_i.route == RouteRespBuf
                               || (cmd_i.route == RouteData && hdr_beat_cur == PayloadBeat));
  assign hdr_push = first && (cmd_i.route != RouteDrop);
  assign early = beat_i.last && !last_cur && !zero_cur && cmd_i.check_len;
  assign ending_answer = beat_i.last && cmd_i.answer;
  assign ending_tm = beat_i.last && cmd_i.tm;

  // An answer packet may not end while the previous answer is still held. A
  // task management answer waits for it as well, because recovery must see the
  // answers of one tag in link order.
  assign go = !pad_q && cmd_valid_i && beat_valid_i
           && (!hdr_push || hdr_ready_i)
           && (!route || out_ready_i)
           && !((ending_answer || ending_tm) && ans_hold_q);
  assign pad_go = pad_q && out_ready_i;

  // An answer cut short is finished with zero beats, so the response buffer gets
  // its full length. A Data In cut short ends its hand-over at the beat it ended on.
  assign start_pad = go && early && (cmd_i.route == RouteRespBuf);
  assign cut_data = early && (cmd_i.route == RouteData);
  assign done = (go && beat_i.last && !start_pad) || (pad_go && rem_last_q);
  assign malformed = pad_q || (cmd_i.check_len && (early || zero_cur));

  assign beat_ready_o = go;
  assign cmd_ready_o = done;

  // OUTPUTS TO THE DMA
  assign hdr_valid_o = go && hdr_push;
  assign hdr_o = cmd_i.din_hdr;
  assign out_valid_o = (go && route) || pad_go;
  assign out_o.data = pad_q ? '0 : beat_i.data;
  assign out_o.last = pad_q ? rem_last_q : (last_cur || cut_data);
  assign out_o.keep = (pad_q ? rem_last_q : last_cur) ? cmd_i.tail_keep : FullKeep;
  assign push_last = out_valid_o && out_ready_i && out_o.last;

  // BEAT COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      pad_q            <= 1'b0;
      beats_plus_one_q <= BeatCountWidth'(1);
      beats_plus_two_q <= BeatCountWidth'(2);
      rem_last_q       <= 1'b0;
      rem_zero_q       <= 1'b0;
      hdr_beat_q       <= '0;
    end else if (go) begin
      busy_q     <= !beat_i.last || start_pad;
      pad_q      <= start_pad;
      hdr_beat_q <= (hdr_beat_cur == PayloadBeat) ? PayloadBeat : hdr_beat_cur + 1'b1;
      if (!zero_cur) begin
        beats_plus_one_q    <= first ? BeatCountWidth'(2) : beats_plus_two_q;
        beats_plus_two_q    <= first ? BeatCountWidth'(3) : beats_plus_two_q + 1'b1;
        rem_last_q <= first ? (cmd_i.total_beats == BeatCountWidth'(2)) : last_seen;
        rem_zero_q <= first ? (cmd_i.total_beats == BeatCountWidth'(1)) : zero_seen;
      end
    end else if (pad_go) begin
      beats_plus_one_q    <= beats_plus_two_q;
      beats_plus_two_q    <= beats_plus_two_q + 1'b1;
      rem_last_q <= last_seen;
      rem_zero_q <= rem_last_q;
      if (rem_last_q) begin
        pad_q  <= 1'b0;
        busy_q <= 1'b0;
      end
    end
  end

  // ANSWER RELEASE
  // An answer waits until the last beat of its response buffer hand-over has been taken.
  assign ans_load = done && cmd_i.answer && !malformed;
  assign fire = ans_hold_q && (ans_wait_q == '0) && (gap_q == '0);
  assign lasts_next = lasts_q + 2'(push_last) - 2'(out_last_taken_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ans_hold_q <= 1'b0;
      ans_wait_q <= '0;
      lasts_q    <= '0;
      gap_q      <= '0;
    end else begin
      lasts_q <= lasts_next;
      if (ans_load) begin
        ans_hold_q <= 1'b1;
        ans_wait_q <= lasts_next;
      end else begin
        if (fire) begin
          ans_hold_q <= 1'b0;
        end
        if (out_last_taken_i && ans_wait_q != '0) begin
          ans_wait_q <= ans_wait_q - 1'b1;
        end
      end
      if (fire) begin
        gap_q <= AnswerGap;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ans_load) begin
      ans_q <= cmd_i.answer_rec;
    end
  end

  assign answer_valid_o = fire;
  assign answer_o = ans_q;

  // TASK MANAGEMENT
  assign tm_resp_valid_o = done && cmd_i.tm && !malformed;
  assign tm_resp_o = cmd_i.tm_rec;
  assign tm_done_o = done && cmd_i.tm;

  // ERRORS
  // Every packet reports at its own end, so the error log follows packet order.
  // Framing is checked ahead of the header checks, so a body that ends early or
  // runs long replaces the code they decided. A task management answer names a
  // slot, so its framing error goes to the log alone.
  assign late_o = done && cmd_i.late;
  assign err_valid_o = done && (malformed || cmd_i.err_code != ErrNone);
  assign err_o = '{
          code: malformed ? ErrRxMalformed : cmd_i.err_code,
          tag_valid: malformed ? !cmd_i.tm : cmd_i.err_on_tag,
          tag: cmd_i.tag,
          info: 16'(cmd_i.type_byte)
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); pad_routed_a :
  assert property (pad_q |-> cmd_valid_i && cmd_i.route == RouteRespBuf);
  pad_payload_a :
  assert property (start_pad |-> route);
  cut_payload_a :
  assert property (go && cut_data |-> route);
  next_step_a :
  assert property (beats_plus_two_q == beats_plus_one_q + 1'b1);
  header_error_unchecked_a :
  assert property (done && cmd_i.check_len |-> !cmd_i.late
                   && !(cmd_i.err_code inside {ErrRxMalformed, ErrRxUnknownType}));
  framing_first_a :
  assert property (err_valid_o && malformed |-> err_o.code == ErrRxMalformed
                   && err_o.tag_valid == !cmd_i.tm);
  tm_quiet_a :
  assert property (done && cmd_i.tm |-> !cmd_i.late && !cmd_i.answer && cmd_i.route == RouteDrop);
  checked_length_a :
  assert property (go && first && cmd_i.check_len |-> cmd_i.total_beats >= 4);
  load_free_a :
  assert property (ans_load |-> !ans_hold_q);
  tm_after_answer_a :
  assert property (tm_done_o |-> !ans_hold_q);
  lasts_range_a :
  assert property (lasts_q <= 2'd2);
  lasts_taken_a :
  assert property (out_last_taken_i |-> lasts_q != '0);
  answer_gap_a :
  assert property (answer_valid_o |=> !answer_valid_o [* 3]);
  hdr_once_a :
  assert property (hdr_valid_o |-> hdr_ready_i);
  out_ready_a :
  assert property (out_valid_o |-> out_ready_i);
`endif

endmodule
