class tb_sg_entry;
  longint unsigned address;
  int unsigned length;

  function new(longint unsigned address, int unsigned length);
    this.address = address;
    this.length = length;
  endfunction

  function void encode(ref bit [7:0] bytes[$]);
    bytes.delete();
    repeat (ScatterEntryBytes) bytes.push_back(8'h00);
    for (int i = 0; i < 8; i++) bytes[i] = 8'(address >> (8 * i));
    for (int i = 0; i < 4; i++) bytes[8 + i] = 8'(length >> (8 * i));
  endfunction
endclass
