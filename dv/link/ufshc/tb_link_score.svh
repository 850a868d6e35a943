class tb_link_score;
  string name;
  int unsigned max_payload = 256;
  byte unsigned expected[$];
  int unsigned lengths[$];
  int unsigned taking;                       // bytes of the packet being taken
  int unsigned delivering;                   // bytes of the packet being delivered
  longint unsigned packets_taken;
  longint unsigned packets_delivered;
  longint unsigned bytes_delivered;
  longint unsigned frames_expected;          // new frames the sender must send
  longint unsigned charges;                  // credit words of those frames

  function new(string name);
    this.name = name;
  endfunction

  // Bytes in a last beat: the highest set bit of keep, and eight for keep zero
  static function int unsigned last_bytes(logic [7:0] keep);
    for (int i = 7; i >= 0; i--) if (keep[i]) return i + 1;
    return 8;
  endfunction

  function void take(logic [63:0] data, logic [7:0] keep, logic last);
    int unsigned count = last ? last_bytes(keep) : 8;
    int unsigned left;
    for (int i = 0; i < int'(count); i++) expected.push_back(data[8*i +: 8]);
    taking += count;
    if (last) begin
      lengths.push_back(taking);
      left = taking;
      while (left > 0) begin
        int unsigned bytes = left > max_payload ? max_payload : left;
        int unsigned words = (bytes + 7) / 8;
        frames_expected++;
        charges += words > MinCharge ? words : MinCharge;
        left -= bytes;
      end
      packets_taken++;
      taking = 0;
    end
  endfunction

  function void deliver(logic [63:0] data, logic [7:0] keep, logic last);
    int unsigned count;
    if ($isunknown({keep, last})) begin
      tb_top_pkg::tb_log::error($sformatf("%s: keep or last unknown on a delivered beat", name));
      return;
    end
    if (!last && keep != 8'hFF)
      tb_top_pkg::tb_log::error($sformatf("%s: keep 0x%02x on a beat that is not last", name, keep));
    if (last && keep == 8'h00) begin
      tb_top_pkg::tb_log::error($sformatf("%s: packet cut short after %0d bytes while the link is up", name, delivering));
      delivering = 0;
      return;
    end
    if (last && (keep & (keep + 8'h01)) != 8'h00)
      tb_top_pkg::tb_log::error($sformatf("%s: keep 0x%02x on a last beat is not a run of low bytes", name, keep));

    count = last ? last_bytes(keep) : 8;
    for (int i = 0; i < int'(count); i++) begin
      if (expected.size() == 0) begin
        tb_top_pkg::tb_log::error($sformatf("%s: byte delivered that was never sent, packet %0d offset %0d",
                                            name, packets_delivered, delivering + i));
        break;
      end
      if (expected[0] != data[8*i +: 8])
        tb_top_pkg::tb_log::error($sformatf("%s: packet %0d byte %0d is 0x%02x, expected 0x%02x", name,
                                            packets_delivered, delivering + i, data[8*i +: 8], expected[0]));
      void'(expected.pop_front());
    end
    delivering += count;
    bytes_delivered += count;

    if (last) begin
      if (lengths.size() == 0)
        tb_top_pkg::tb_log::error($sformatf("%s: packet of %0d bytes delivered that was never sent", name, delivering));
      else
        tb_top_pkg::tb_log::check(lengths.pop_front() == delivering,
                                  $sformatf("%s: packet %0d delivered with %0d bytes, a different length than sent",
                                            name, packets_delivered, delivering));
      packets_delivered++;
      delivering = 0;
    end
  endfunction

  function bit drained();
    return expected.size() == 0 && lengths.size() == 0 && taking == 0 && delivering == 0;
  endfunction
endclass
