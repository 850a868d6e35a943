class tb_upiu;
  bit [7:0] bytes[$];

  function new();
    repeat (HeaderBytes) bytes.push_back(8'h00);
  endfunction

  static function tb_upiu make(bit [7:0] kind, bit [7:0] flags, bit [7:0] lun, bit [7:0] tag);
    tb_upiu upiu = new();
    upiu.bytes[0] = kind;
    upiu.bytes[1] = flags;
    upiu.bytes[2] = lun;
    upiu.bytes[3] = tag;
    return upiu;
  endfunction

  function bit [7:0] get8(int index);
    return index < bytes.size() ? bytes[index] : 8'h00;
  endfunction

  function bit [31:0] get32(int index);
    return {get8(index + 3), get8(index + 2), get8(index + 1), get8(index)};
  endfunction

  function void set32(int index, bit [31:0] value);
    for (int i = 0; i < 4; i++) bytes[index + i] = value[8*i +: 8];
  endfunction

  // HEADER FIELDS
  function bit [7:0] kind();            return get8(0); endfunction
  function bit [7:0] flags();           return get8(1); endfunction
  function bit [7:0] lun();             return get8(2); endfunction
  function bit [7:0] tag();             return get8(3); endfunction
  function bit [7:0] function_code();   return get8(4); endfunction
  function bit [7:0] response();        return get8(6); endfunction
  function bit [7:0] status();          return get8(7); endfunction
  function bit [31:0] segment_length(); return get32(8); endfunction
  function bit [31:0] word1();          return get32(12); endfunction
  function bit [31:0] word2();          return get32(16); endfunction
  function bit [31:0] word3();          return get32(20); endfunction

  function void set_response(bit [7:0] value); bytes[6] = value; endfunction
  function void set_status(bit [7:0] value);   bytes[7] = value; endfunction
  function void set_word1(bit [31:0] value);   set32(12, value); endfunction
  function void set_word2(bit [31:0] value);   set32(16, value); endfunction
  function void set_word3(bit [31:0] value);   set32(20, value); endfunction

  function void set_data(const ref bit [7:0] payload[$]);
    bytes = bytes[0:HeaderBytes-1];
    set32(8, 32'(payload.size()));
    foreach (payload[i]) bytes.push_back(payload[i]);
  endfunction

  function bit [7:0] data(int index);
    return get8(HeaderBytes + index);
  endfunction

  function int unsigned data_bytes();
    return bytes.size() > HeaderBytes ? bytes.size() - HeaderBytes : 0;
  endfunction

  // True when every listed header byte is zero.
  function bit zero_bytes(int first, int last);
    for (int i = first; i <= last; i++) if (get8(i) != 8'h00) return 1'b0;
    return 1'b1;
  endfunction

  function string describe();
    return $sformatf("type 0x%02x flags 0x%02x lun 0x%02x tag %0d resp 0x%02x status 0x%02x len %0d w1 0x%08x w2 0x%08x w3 0x%08x",
                     kind(), flags(), lun(), tag(), response(), status(), segment_length(), word1(), word2(), word3());
  endfunction
endclass
