// Receive routing of buffered beats to the DMA, with answer and task management release.
module mo_rx_route
  import mo_pkg::*;
  import mo_rx_pkg::*;
#(
    parameter int unsigned CmdDepth  = 4,
    parameter int unsigned BeatDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Packet decisions
    input  logic    cmd_push_i,
    output logic    cmd_space_o,
    input  rx_cmd_t cmd_in_i,

    // Beats from the tap
    input  logic     beat_push_i,
    output logic     beat_space_o,
    input  rx_beat_t beat_in_i,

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
  localparam int unsigned CountLowWidth = BeatCountWidth / 2;
  localparam int unsigned CountHighWidth = BeatCountWidth - CountLowWidth;
  localparam logic [CountLowWidth-1:0] LowBeforeFull = {{(CountLowWidth - 1) {1'b1}}, 1'b0};

  // PACKET STATE
  logic busy_q;
  logic pad_q;
  logic [BeatCountWidth-1:0] beats_plus_one_q;  // beats taken plus one
  logic [BeatCountWidth-1:0] beats_plus_two_q;  // beats taken plus two
  logic two_low_full_q;  // low half of beats_plus_two_q all ones
  logic [BeatCountWidth-1:0] two_step;
  logic two_step_full;
  logic rem_last_q;  // one beat left
  logic rem_zero_q;  // every expected beat seen
  logic [2:0] hdr_beat_q;

  logic first;
  logic last_seen;
  logic zero_seen;
  logic last_cur;
  logic zero_cur;
  logic [2:0] hdr_beat_cur;
  logic route;
  logic payload;  // Data In beat at the payload position
  logic data_beat;  // payload beat handed to the DMA
  logic first_data;  // first beat of a Data In
  logic wait_next;  // payload beat that waits for the beat behind it
  logic next_cut;  // the beat behind the head is a cut beat
  logic more;  // a beat waits behind the head
  logic payload_in;  // the first payload beat of a Data In at the head is buffered
  logic payload_cut;  // and it is a cut beat
  logic hdr_push;
  logic early;
  logic ending_answer;
  logic ending_tm;
  logic go;
  logic pad_go;
  logic start_pad;
  logic done;
  logic malformed;
  logic cut_data;
  logic push_last;

  // ANSWER RELEASE
  logic ans_hold_q;
  answer_t ans_q;
  logic [1:0] ans_wait_q;  // last beats ahead of the answer in the output slice
  logic [1:0] lasts_q;  // last beats in the output slice
  logic [1:0] lasts_next;
  logic [1:0] gap_q;
  logic ans_load;
  logic fire;

  assign first = !busy_q;

  // SLOTS
  localparam int unsigned CmdPtrWidth = $clog2(CmdDepth);
  localparam int unsigned BeatPtrWidth = $clog2(BeatDepth);
  rx_cmd_t cmd_slot_q[CmdDepth];
  logic [CmdPtrWidth-1:0] cmd_wr_q;
  logic [CmdPtrWidth-1:0] cmd_rd_q;
  logic [CmdPtrWidth:0] cmd_count_q;
  logic cmd_valid;
  logic cmd_pop;
  rx_cmd_t cmd;
  rx_beat_t beat_slot_q[BeatDepth];
  logic [BeatPtrWidth-1:0] beat_wr_q;
  logic [BeatPtrWidth-1:0] beat_rd_q;
  logic [BeatPtrWidth:0] beat_count_q;
  logic beat_valid;
  logic beat_pop;
  rx_beat_t beat;

  // Commands and beats are read straight from their slots by registered
  // pointers, so the late packet step moves only pointers and counts and never
  // enables the wide data. The free slot takes the input in every cycle, pushed
  // or not, so the push reaches no data either.
  assign cmd_space_o  = (cmd_count_q != (CmdPtrWidth + 1)'(CmdDepth));
  assign cmd_valid    = (cmd_count_q != '0);
  assign cmd          = cmd_slot_q[cmd_rd_q];
  assign beat_space_o = (beat_count_q != (BeatPtrWidth + 1)'(BeatDepth));
  assign beat_valid   = (beat_count_q != '0);
  assign beat         = beat_slot_q[beat_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_wr_q     <= '0;
      cmd_rd_q     <= '0;
      cmd_count_q  <= '0;
      beat_wr_q    <= '0;
      beat_rd_q    <= '0;
      beat_count_q <= '0;
    end else begin
      if (cmd_push_i) begin
        cmd_wr_q <= cmd_wr_q + 1'b1;
      end
      if (cmd_pop) begin
        cmd_rd_q <= cmd_rd_q + 1'b1;
      end
      if (cmd_push_i && !cmd_pop) begin
        cmd_count_q <= cmd_count_q + 1'b1;
      end else if (cmd_pop && !cmd_push_i) begin
        cmd_count_q <= cmd_count_q - 1'b1;
      end

      if (beat_push_i) begin
        beat_wr_q <= beat_wr_q + 1'b1;
      end
      if (beat_pop) begin
        beat_rd_q <= beat_rd_q + 1'b1;
      end
      if (beat_push_i && !beat_pop) begin
        beat_count_q <= beat_count_q + 1'b1;
      end else if (beat_pop && !beat_push_i) begin
        beat_count_q <= beat_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_space_o) begin
      cmd_slot_q[cmd_wr_q] <= cmd_in_i;
    end
    if (beat_space_o) begin
      beat_slot_q[beat_wr_q] <= beat_in_i;
    end
  end

  // The beats are counted up and compared with the total, so no subtraction
  // from the command waits behind the first-beat select.
  assign last_seen = beats_plus_two_q == cmd.total_beats;
  assign zero_seen = beats_plus_one_q == cmd.total_beats;
  assign last_cur = !first && rem_last_q;
  assign zero_cur = !first && rem_zero_q;
  assign hdr_beat_cur = first ? '0 : hdr_beat_q;

  // The DMA writes every payload beat it is handed, so a Data In starts its
  // hand-over only once its first payload beat is buffered and carries data,
  // and a payload beat that may not be the last one waits until the beat
  // behind it is in. The hand-over then ends on the last beat that carried
  // data when a cut beat follows.
  assign payload = (cmd.route == RouteData) && (hdr_beat_cur == PayloadBeat);
  assign data_beat = payload && !zero_cur && !beat.cut;
  assign first_data = first && (cmd.route == RouteData);
  assign wait_next = data_beat && !beat.last && !last_cur;
  assign next_cut = beat_slot_q[beat_rd_q+1'b1].cut;
  assign more = (beat_count_q[BeatPtrWidth:1] != '0);
  assign payload_in = (beat_count_q > (BeatPtrWidth + 1)'(PayloadBeat));
  assign payload_cut = beat_slot_q[beat_rd_q+BeatPtrWidth'(PayloadBeat)].cut;
  assign route = (cmd.route == RouteRespBuf && !zero_cur) || data_beat;
  assign hdr_push = first && (cmd.route == RouteRespBuf || (first_data && !payload_cut));
  assign early = beat.last && !last_cur && !zero_cur && cmd.check_len;
  assign ending_answer = beat.last && cmd.answer;
  assign ending_tm = beat.last && cmd.tm;

  // An answer packet may not end while the previous answer is still held. A
  // task management answer waits for it as well, because recovery must see the
  // answers of one tag in link order.
  assign go = !pad_q && cmd_valid && beat_valid
           && (!hdr_push || hdr_ready_i)
           && (!route || out_ready_i)
           && (!first_data || payload_in)
           && (!wait_next || more)
           && !((ending_answer || ending_tm) && ans_hold_q);
  assign pad_go = pad_q && out_ready_i;

  // An answer cut short is finished with zero beats, so the response buffer gets
  // its full length. A Data In cut short ends its hand-over at the beat it ended on.
  assign start_pad = go && early && (cmd.route == RouteRespBuf);
  assign cut_data = early && (cmd.route == RouteData) && !beat.cut;
  assign done = (go && beat.last && !start_pad) || (pad_go && rem_last_q);
  assign malformed = pad_q || (cmd.check_len && (early || zero_cur || beat.cut));

  assign beat_pop = go;
  assign cmd_pop = done;

  // OUTPUTS TO THE DMA
  assign hdr_valid_o = go && hdr_push;
  assign hdr_o = cmd.din_hdr;
  assign out_valid_o = (go && route) || pad_go;
  assign out_o.data = pad_q ? '0 : beat.data;
  assign out_o.last = pad_q ? rem_last_q : (last_cur || cut_data || (wait_next && next_cut));
  assign out_o.keep = (pad_q ? rem_last_q : last_cur) ? cmd.tail_keep : FullKeep;
  assign push_last = out_valid_o && out_ready_i && out_o.last;

  // BEAT COUNT
  // The count steps in two halves, with the carry into the upper half taken
  // from a flag of the lower half, so no carry runs the full width in one cycle.
  assign two_step = {
    beats_plus_two_q[BeatCountWidth-1:CountLowWidth] + CountHighWidth'(two_low_full_q),
    beats_plus_two_q[CountLowWidth-1:0] + 1'b1
  };
  assign two_step_full = (beats_plus_two_q[CountLowWidth-1:0] == LowBeforeFull);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      pad_q            <= 1'b0;
      beats_plus_one_q <= BeatCountWidth'(1);
      beats_plus_two_q <= BeatCountWidth'(2);
      two_low_full_q   <= 1'b0;
      rem_last_q       <= 1'b0;
      rem_zero_q       <= 1'b0;
      hdr_beat_q       <= '0;
    end else if (go) begin
      busy_q     <= !beat.last || start_pad;
      pad_q      <= start_pad;
      hdr_beat_q <= (hdr_beat_cur == PayloadBeat) ? PayloadBeat : hdr_beat_cur + 1'b1;
      if (!zero_cur) begin
        beats_plus_one_q <= first ? BeatCountWidth'(2) : beats_plus_two_q;
        beats_plus_two_q <= first ? BeatCountWidth'(3) : two_step;
        two_low_full_q <= first ? 1'b0 : two_step_full;
        rem_last_q <= first ? (cmd.total_beats == BeatCountWidth'(2)) : last_seen;
        rem_zero_q <= first ? (cmd.total_beats == BeatCountWidth'(1)) : zero_seen;
      end
    end else if (pad_go) begin
      beats_plus_one_q <= beats_plus_two_q;
      beats_plus_two_q <= two_step;
      two_low_full_q <= two_step_full;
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
  assign ans_load = done && cmd.answer && !malformed;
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

  // The record is taken in every cycle no answer is held, so the late load
  // reaches only the hold flag.
  always_ff @(posedge clk_i) begin
    if (!ans_hold_q) begin
      ans_q <= cmd.answer_rec;
    end
  end

  assign answer_valid_o = fire;
  assign answer_o = ans_q;

  // TASK MANAGEMENT
  assign tm_resp_valid_o = done && cmd.tm && !malformed;
  assign tm_resp_o = cmd.tm_rec;
  assign tm_done_o = done && cmd.tm;

  // ERRORS
  // Every packet reports at its own end, so the error log follows packet order.
  // Framing is checked ahead of the header checks, so a body that ends early or
  // runs long replaces the code they decided. A task management answer names a
  // slot, so its framing error goes to the log alone.
  assign late_o = done && cmd.late;
  assign err_valid_o = done && (malformed || cmd.err_code != ErrNone);
  assign err_o = '{
          code: malformed ? ErrRxMalformed : cmd.err_code,
          tag_valid: malformed ? !cmd.tm : cmd.err_on_tag,
          tag: cmd.tag,
          info: 16'(cmd.type_byte)
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); pad_routed_a :
  assert property (pad_q |-> cmd_valid && cmd.route == RouteRespBuf);
  pad_payload_a :
  assert property (start_pad |-> route);
  cut_payload_a :
  assert property (go && cut_data |-> route);
  next_step_a :
  assert property (beats_plus_two_q == beats_plus_one_q + 1'b1);
  low_full_a :
  assert property (two_low_full_q == (beats_plus_two_q[CountLowWidth-1:0] == '1));
  cmd_push_room_a :
  assert property (cmd_push_i |-> cmd_space_o);
  beat_push_room_a :
  assert property (beat_push_i |-> beat_space_o);
  cmd_pop_valid_a :
  assert property (cmd_pop |-> cmd_valid);
  beat_pop_valid_a :
  assert property (beat_pop |-> beat_valid);
  cmd_stable_a :
  assert property (cmd_valid && !cmd_pop |=> cmd_valid && $stable(cmd));
  beat_stable_a :
  assert property (beat_valid && !beat_pop |=> beat_valid && $stable(beat));
  header_error_unchecked_a :
  assert property (done && cmd.check_len |-> !cmd.late
                   && !(cmd.err_code inside {ErrRxMalformed, ErrRxUnknownType}));
  framing_first_a :
  assert property (err_valid_o && malformed |-> err_o.code == ErrRxMalformed
                   && err_o.tag_valid == !cmd.tm);
  tm_quiet_a :
  assert property (done && cmd.tm |-> !cmd.late && !cmd.answer && cmd.route == RouteDrop);
  checked_length_a :
  assert property (go && first && cmd.check_len |-> cmd.total_beats >= 4);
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

  // Cut beats
  cut_carries_nothing_a :
  assert property (go && beat.cut |-> !data_beat && (cmd.route != RouteRespBuf || beat.data == '0));
  cut_ends_packet_a :
  assert property (go && beat.cut |-> done || start_pad);
  cut_malformed_a :
  assert property (done && beat.cut && cmd.check_len |-> err_valid_o && err_o.code == ErrRxMalformed
                   && !ans_load && !tm_resp_valid_o);
  din_header_with_data_a :
  assert property (hdr_valid_o && cmd.route == RouteData |-> first && payload_in && !payload_cut);
  din_ends_before_cut_a :
  assert property (go && wait_next && next_cut |-> out_valid_o && out_o.last);
`endif

endmodule
