class tb_link_cut;
  tb_upiu packet;                            // the packet as sent, or the beats taken before the cut
  int unsigned beats;                        // beats taken before the cut
  bit engine_reset;                          // ended by the engine's reset, not the link's
  realtime at;
endclass

typedef enum int {LinkUp, LinkDraining, LinkStopping, LinkLow, LinkWaking} link_state_e;

// Plays the link layer's reset as both link models see it. Every decision is
// made at a falling edge from the beats that the coming rising edge takes,
// and both models obey it from that rising edge, so the two streams stop in
// the same cycle.
class tb_link_run;
  tb_rng rng;

  // PLAN
  bit [7:0] tx_cut_kind;
  int tx_cut_tag = -1;                       // any tag when negative
  int unsigned tx_cut_beats;                 // cut after this many beats, 0 for no cut
  tb_upiu rx_cut_packet;
  int unsigned rx_cut_beats;
  int unsigned gap_max = 3;                  // cycles between the last beat and the run input falling
  int unsigned low_min = 2;
  int unsigned low_max = 6;
  bit idle_pulses;                           // run input low now and then with no packet open
  int unsigned idle_gap_min = 40;
  int unsigned idle_gap_max = 400;

  // NEXT CYCLE
  link_state_e state;
  bit stop;                                  // no beat taken and none started
  bit hold_new;                              // no packet started
  bit low;                                   // run input low
  local int unsigned count;
  local bit idle_pulse;

  // STREAM VIEW
  int unsigned tx_beats;                     // beats taken of the open packet
  bit [7:0] tx_kind;
  bit [7:0] tx_tag;
  int unsigned tx_length;                    // data segment length of the open packet
  int unsigned rx_beats;
  tb_upiu rx_packet;                         // packet the source is sending, set by the source

  // RECORD
  tb_link_cut tx_cuts[$];
  tb_link_cut rx_cuts[$];
  int unsigned pulses;
  int unsigned idle_count;
  int unsigned idle_over_offer;              // the engine offered a first beat that was not taken
  int unsigned idle_over_waiting;            // the source held a packet not yet started

  // CHECKS AFTER A TRANSMIT CUT
  local bit forbidden[bit [63:0]];           // remaining data beats of cut Data Out packets
  local bit first_due;
  local int unsigned unchecked;              // falling edges left before the checks start
  int unsigned beats_checked;

  function new(longint unsigned seed);
    rng = new(seed, 41);
    count = rng.range(idle_gap_min, idle_gap_max);
  endfunction

  static function bit host_type(bit [7:0] kind);
    return kind inside {TypeNopOut, TypeCommand, TypeDataOut, TypeTmRequest, TypeQueryRequest};
  endfunction

  // Beats left in each open packet after the coming edge
  function int unsigned tx_left();
    return tx_beats < HeaderBytes / 8 ? 0 : HeaderBytes / 8 + (tx_length + 7) / 8 - tx_beats;
  endfunction

  function int unsigned rx_left();
    return rx_packet == null || rx_beats == 0 ? 0 : (rx_packet.bytes.size() + 7) / 8 - rx_beats;
  endfunction

  function void arm_tx_cut(bit [7:0] kind, int tag, int unsigned beats);
    tx_cut_kind = kind;
    tx_cut_tag = tag;
    tx_cut_beats = beats;
  endfunction

  function void arm_rx_cut(tb_upiu packet, int unsigned beats);
    rx_cut_packet = packet;
    rx_cut_beats = beats;
  endfunction

  // FALLING EDGE
  function void step(logic tx_valid, logic tx_ready, logic [63:0] tx_data, logic tx_last,
                     logic rx_valid, logic rx_ready, logic rx_last, logic engine_run);
    bit tx_fire = tx_valid === 1'b1 && tx_ready === 1'b1;
    bit rx_fire = rx_valid === 1'b1 && rx_ready === 1'b1;
    bit trigger = 1'b0;

    check_offer(tx_valid === 1'b1, tx_data);

    // Beats taken at the coming edge
    if (low || engine_run !== 1'b1) begin
      tx_beats = 0;
      rx_beats = 0;
    end
    if (tx_fire) begin
      if (tx_beats == 0) begin
        tx_kind = tx_data[7:0];
        tx_tag = tx_data[31:24];
      end
      if (tx_beats == 1) tx_length = tx_data[31:0];
      tx_beats = tx_last ? 0 : tx_beats + 1;
      if (!tx_last && tx_cut_beats != 0 && tx_beats == tx_cut_beats && tx_kind == tx_cut_kind
          && (tx_cut_tag < 0 || int'(tx_tag) == tx_cut_tag)) begin
        tx_cut_beats = 0;
        trigger = 1'b1;
      end
    end
    if (rx_fire) begin
      rx_beats = rx_last ? 0 : rx_beats + 1;
      if (!rx_last && rx_cut_packet != null && rx_packet == rx_cut_packet && rx_beats == rx_cut_beats) begin
        rx_cut_packet = null;
        trigger = 1'b1;
      end
    end

    // State of the next cycle
    case (state)
      LinkUp: begin
        if (trigger) begin
          idle_pulse = 1'b0;
          count = rng.range(0, gap_max);
          if (count == 0) fall(tx_valid === 1'b1);
          else begin
            state = LinkStopping;
            stop = 1'b1;
            count--;
          end
        end else if (idle_pulses && engine_run === 1'b1) begin
          if (count > 0) count--;
          else begin
            state = LinkDraining;
            hold_new = 1'b1;
          end
        end
      end
      // No packet starts until both streams are between packets.
      LinkDraining: begin
        if (tx_beats == 0 && rx_beats == 0) begin
          idle_pulse = 1'b1;
          hold_new = 1'b0;
          fall(tx_valid === 1'b1);
        end
      end
      LinkStopping: begin
        if (count == 0) fall(tx_valid === 1'b1);
        else count--;
      end
      LinkLow: begin
        if (count > 1) count--;
        else begin
          state = LinkWaking;
          low = 1'b0;
        end
      end
      default: begin
        state = LinkUp;
        stop = 1'b0;
        count = rng.range(idle_gap_min, idle_gap_max);
      end
    endcase
  endfunction

  local function void fall(bit offered);
    state = LinkLow;
    stop = 1'b1;
    low = 1'b1;
    count = rng.range(low_min, low_max);
    pulses++;
    if (idle_pulse) begin
      idle_count++;
      if (offered) idle_over_offer++;
      if (rx_packet != null) idle_over_waiting++;
    end
  endfunction

  // After a transmit packet is cut, the next beat offered starts a packet
  // and no remaining beat of the cut packet is ever offered.
  local function void check_offer(bit valid, bit [63:0] data);
    if (unchecked > 0) begin
      unchecked--;
      return;
    end
    if (!valid) return;
    if (first_due) begin
      first_due = 1'b0;
      beats_checked++;
      tb_log::check(host_type(data[7:0]) && data[47:40] == 8'h00,
                    $sformatf("link run: first beat offered after the cut, 0x%016x, does not start a UPIU", data));
    end
    if (forbidden.num() > 0) begin
      beats_checked++;
      if (forbidden.exists(data))
        tb_log::error($sformatf("link run: beat 0x%016x of a cut Data Out offered after the run input was low", data));
    end
  endfunction

  // RECORDS FROM THE MODELS
  // Called by the sink at the rising edge that ends the first cycle of the
  // cut. The engine sees its run input a cycle late and may show its last
  // beat for one more cycle, so the checks start with the third cycle.
  function void tx_cut(tb_upiu partial, bit engine_reset);
    tb_link_cut cut = new();
    cut.packet = partial;
    cut.beats = (partial.bytes.size() + 7) / 8;
    cut.engine_reset = engine_reset;
    cut.at = $realtime;
    tx_cuts.push_back(cut);
    tb_log::note($sformatf("link run: transmit packet cut after %0d beats: %s", cut.beats, partial.describe()));
    first_due = 1'b1;
    unchecked = engine_reset ? 0 : 1;
    if (partial.kind() == TypeDataOut && cut.beats >= HeaderBytes / 8) begin
      forbid_rest(partial, cut.beats);
      g_device.data_out_cut(partial);
    end
  endfunction

  local function void forbid_rest(tb_upiu partial, int unsigned beats);
    tb_dev_task task_state = g_device.task_of(int'(partial.tag()));
    int unsigned offset = partial.word2();
    int unsigned length = partial.segment_length();
    if (task_state == null) return;
    for (int unsigned beat = beats - HeaderBytes / 8; 8 * (beat + 1) <= length; beat++) begin
      bit [63:0] data = '0;
      int unsigned position = offset + 8 * beat;
      if (position + 8 > task_state.cmd.write_data.size()) break;
      for (int i = 0; i < 8; i++) data[8*i +: 8] = task_state.cmd.write_data[position + i];
      forbidden[data] = 1'b1;
    end
  endfunction

  function void rx_cut(tb_upiu packet, int unsigned beats, bit engine_reset);
    tb_link_cut cut = new();
    cut.packet = packet;
    cut.beats = beats;
    cut.engine_reset = engine_reset;
    cut.at = $realtime;
    rx_cuts.push_back(cut);
    tb_log::note($sformatf("link run: receive packet cut after %0d beats: %s", beats, packet.describe()));
  endfunction
endclass
