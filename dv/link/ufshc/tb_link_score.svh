class tb_link_packet;
  byte unsigned bytes[$];
  bit whole;                                 // taken to its last beat
  bit certain = 1'b1;                        // must arrive whole, or cut where predicted
  int cut_at = -1;                           // bytes delivered before the predicted cut beat

  function string describe();
    if (cut_at >= 0) return $sformatf("%0d bytes and a cut beat", cut_at);
    return $sformatf("%0d bytes%s%s", bytes.size(), whole ? "" : " taken so far", certain ? "" : ", which may be lost or cut");
  endfunction
endclass

class tb_link_score;
  string name;
  int unsigned max_payload = 256;
  tb_link_packet pending[$];                 // taken and not yet delivered, oldest first
  tb_link_packet taking;                     // packet whose last beat is still to come
  byte unsigned delivering[$];               // bytes of the packet being delivered
  bit opening_uncertain;                     // packets starting now may be lost or cut

  // TALLIES
  longint unsigned packets_taken;
  longint unsigned packets_delivered;        // whole
  longint unsigned bytes_delivered;
  longint unsigned packets_cut;              // ended by a cut beat
  longint unsigned packets_ended;            // ended where they stood by a reset of the receiving side
  longint unsigned packets_lost;
  longint unsigned cuts_predicted;
  longint unsigned delivered_at_reset;       // whole packets delivered before the receiving side's last reset
  int unsigned last_ended_bytes;             // bytes of the last packet ended by such a reset
  longint unsigned frames_expected;          // new frames of the session that the sender must send
  longint unsigned charges;                  // credit words of those frames
  int unsigned sender_discards;              // TX_DISCARDS of the sending end
  int unsigned receiver_discards;            // RX_DISCARDS of the receiving end

  function new(string name);
    this.name = name;
  endfunction

  // Bytes in a last beat: the highest set bit of keep, and eight for keep zero
  static function int unsigned last_bytes(logic [7:0] keep);
    for (int i = 7; i >= 0; i--) if (keep[i]) return i + 1;
    return 8;
  endfunction

  function void add_frames(int unsigned bytes);
    while (bytes > 0) begin
      int unsigned payload = bytes > max_payload ? max_payload : bytes;
      int unsigned words = (payload + 7) / 8;
      frames_expected++;
      charges += words > MinCharge ? words : MinCharge;
      bytes -= payload;
    end
  endfunction

  // SENDING SIDE
  function void take(logic [63:0] data, logic [7:0] keep, logic last);
    int unsigned count = last ? last_bytes(keep) : 8;
    if (taking == null) begin
      taking = new();
      taking.certain = !opening_uncertain;
      pending.push_back(taking);
    end
    for (int i = 0; i < int'(count); i++) taking.bytes.push_back(data[8*i +: 8]);
    if (last) begin
      taking.whole = 1'b1;
      if (taking.certain) add_frames(taking.bytes.size());
      packets_taken++;
      taking = null;
    end
  endfunction

  // The upper side of the sending end is reset with a packet open. Its
  // closed frames still go out and the receiving end ends them with a cut
  // beat.
  function void sender_side_reset();
    int unsigned closed;
    if (taking == null) return;
    if (taking.certain) begin
      closed = taking.bytes.size() / max_payload * max_payload;
      sender_discards++;
      if (closed == 0) begin
        foreach (pending[i]) if (pending[i] == taking) begin
          pending.delete(i);
          break;
        end
        packets_lost++;
      end else begin
        taking.cut_at = int'(closed);
        add_frames(closed);
        receiver_discards++;
        cuts_predicted++;
      end
    end
    taking.whole = 1'b0;
    taking = null;
  endfunction

  // A reset of the sending end loses or cuts whatever it holds.
  function void sender_end_reset();
    foreach (pending[i]) pending[i].certain = 1'b0;
    if (taking != null) begin
      taking.certain = 1'b0;
      taking = null;
    end
  endfunction

  // RECEIVING SIDE
  function void deliver(logic [63:0] data, logic [7:0] keep, logic last);
    int unsigned count;
    if ($isunknown({keep, last})) begin
      tb_top_pkg::tb_log::error($sformatf("%s: keep or last unknown on a delivered beat", name));
      return;
    end
    if (!last && keep != 8'hFF)
      tb_top_pkg::tb_log::error($sformatf("%s: keep 0x%02x on a beat that is not last", name, keep));

    if (last && keep == 8'h00) begin
      if (data != '0) tb_top_pkg::tb_log::error($sformatf("%s: cut beat carries data 0x%016x", name, data));
      if (delivering.size() == 0) tb_top_pkg::tb_log::error($sformatf("%s: cut beat with no packet open", name));
      else finish_delivery(1'b1, 1'b0);
      return;
    end
    if (last && (keep & (keep + 8'h01)) != 8'h00)
      tb_top_pkg::tb_log::error($sformatf("%s: keep 0x%02x on a last beat is not a run of low bytes", name, keep));

    count = last ? last_bytes(keep) : 8;
    for (int i = 0; i < int'(count); i++) delivering.push_back(data[8*i +: 8]);
    bytes_delivered += count;
    if (last) finish_delivery(1'b0, 1'b0);
  endfunction

  // The upper side of the receiving end is reset, or the receiving end
  // itself, which ends the packet being delivered where it stands.
  function void receiver_side_reset(bit counted);
    delivered_at_reset = packets_delivered;
    if (delivering.size() == 0) return;
    if (counted) receiver_discards++;
    last_ended_bytes = delivering.size();
    finish_delivery(1'b0, 1'b1);
  endfunction

  // A reset of the receiving end loses what it held, and what the sending
  // end takes until it sees the peer restart.
  function void receiver_end_reset();
    receiver_side_reset(1'b0);
    foreach (pending[i]) pending[i].certain = 1'b0;
    if (taking != null) taking.certain = 1'b0;
    opening_uncertain = 1'b1;
  endfunction

  function void new_session();
    frames_expected = 0;
    charges = 0;
  endfunction

  // MATCHING
  // A delivered packet is matched against the oldest packet taken. Packets
  // that a link reset may have lost are skipped, and no other packet is.
  local function bit fits(tb_link_packet packet, bit cut, bit ended);
    int unsigned length = delivering.size();
    if (length > packet.bytes.size()) return 1'b0;
    for (int unsigned i = 0; i < length; i++) if (delivering[i] != packet.bytes[i]) return 1'b0;
    if (ended) return 1'b1;
    if (cut) return !packet.certain || packet.cut_at == int'(length);
    return packet.whole && packet.cut_at < 0 && length == packet.bytes.size();
  endfunction

  local function int unsigned first_difference(tb_link_packet packet);
    for (int unsigned i = 0; i < delivering.size(); i++)
      if (i >= packet.bytes.size() || delivering[i] != packet.bytes[i]) return i;
    return delivering.size();
  endfunction

  local function void finish_delivery(bit cut, bit ended);
    int found = -1;
    string how = ended ? "ended by a reset" : cut ? "and a cut beat" : "whole";
    foreach (pending[i]) begin
      if (fits(pending[i], cut, ended)) begin
        found = i;
        break;
      end
      if (pending[i].certain) break;
    end

    // After a mismatch the scoreboard takes up the first packet that fits,
    // or drops the oldest, so that one fault is reported once.
    if (found < 0) begin
      if (pending.size() == 0) begin
        tb_top_pkg::tb_log::error($sformatf("%s: packet %0d of %0d bytes %s delivered, none was sent", name,
                                            packets_delivered, delivering.size(), how));
        delivering.delete();
        return;
      end
      tb_top_pkg::tb_log::error($sformatf("%s: packet %0d of %0d bytes %s delivered, expected %s, first difference at byte %0d",
                                          name, packets_delivered, delivering.size(), how, pending[0].describe(),
                                          first_difference(pending[0])));
      found = 0;
      foreach (pending[i]) if (fits(pending[i], cut, 1'b1)) begin
        found = i;
        break;
      end
    end

    repeat (found) begin
      void'(pending.pop_front());
      packets_lost++;
    end
    void'(pending.pop_front());
    if (ended) packets_ended++;
    else if (cut) packets_cut++;
    else packets_delivered++;
    delivering.delete();
  endfunction

  function bit drained();
    if (taking != null || delivering.size() > 0) return 1'b0;
    foreach (pending[i]) if (pending[i].certain) return 1'b0;
    return 1'b1;
  endfunction

  // Packets left over from a link reset were lost.
  function void forget_lost();
    packets_lost += pending.size();
    pending.delete();
  endfunction
endclass
