class tb_link_peer_packet;
  int id;
  bit maybe_lost;  // in flight when an end restarted
  byte unsigned bytes[$];
  longint unsigned first_cycle;  // first beat taken by the block
  int cut_bytes = -1;  // bytes in frames closed before the engine ended it, -1 if whole
endclass

class tb_link_peer_frame;
  tb_link_peer_packet packet;
  int seq;
  int count;  // payload bytes, 1 to 256
  bit first;
  bit last;
  bit [63:0] payload[$];

  function int words();
    return (count + 7) / 8;
  endfunction

  function int charge();
    return (words() < 8) ? 8 : words();
  endfunction

  function bit same(tb_link_peer_frame other);
    if (other.seq != seq || other.count != count || other.first != first || other.last != last)
      return 1'b0;
    if (other.payload.size() != payload.size()) return 1'b0;
    foreach (payload[i]) if (other.payload[i] != payload[i]) return 1'b0;
    return 1'b1;
  endfunction
endclass

class tb_link_peer_word;
  bit [63:0] data;
  bit ctrl;
  bit err;
  int kind;
  bit faulted;  // changed on its way in
  longint unsigned due;
endclass
