class tb_mem;
  typedef struct {
    longint unsigned low;
    longint unsigned high;
    int owner;
  } region_t;

  local bit [7:0] data[longint unsigned];
  local region_t regions[$];
  local longint unsigned next_free;
  tb_rng rng;

  function new(tb_rng rng);
    this.rng = rng;
    next_free = 64'h0000_0001_2000_0000;
  endfunction

  // Bytes never written read as a fixed hash of their address, so a byte
  // the engine should not have touched can be checked without a copy.
  static function bit [7:0] background(longint unsigned address);
    bit [63:0] hash = address * 64'h9E37_79B9_7F4A_7C15;
    return hash[63:56] ^ hash[36:29];
  endfunction

  function bit [7:0] read8(longint unsigned address);
    if (data.exists(address)) return data[address];
    return background(address);
  endfunction

  function void write8(longint unsigned address, bit [7:0] value);
    data[address] = value;
  endfunction

  function longint unsigned read_le(longint unsigned address, int bytes);
    longint unsigned value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | 64'(read8(address + 64'(i)));
    return value;
  endfunction

  function void write_le(longint unsigned address, longint unsigned value, int bytes);
    for (int i = 0; i < bytes; i++) write8(address + 64'(i), 8'(value >> (8 * i)));
  endfunction

  function void write_bytes(longint unsigned address, const ref bit [7:0] values[$]);
    foreach (values[i]) write8(address + 64'(i), values[i]);
  endfunction

  // ALLOCATION
  // Blocks are never reused, so stale data of an old command cannot hide a
  // missing write of a new one.
  function longint unsigned allocate(longint unsigned bytes, int unsigned alignment, int unsigned max_skew);
    longint unsigned address;
    next_free += 64'(rng.range(0, 3)) * 64'd4096 + 64'(rng.range(0, 255));
    address = (next_free + 64'(alignment) - 1) & ~(64'(alignment) - 1);
    if (max_skew > 0) address += 64'(rng.range(0, max_skew));
    next_free = address + bytes + 64'd64;
    return address;
  endfunction

  // WRITABLE REGIONS
  function void allow(longint unsigned low, longint unsigned bytes, int owner);
    region_t region;
    if (bytes == 0) return;
    region.low = low;
    region.high = low + bytes;
    region.owner = owner;
    regions.push_back(region);
  endfunction

  function void revoke(int owner);
    for (int i = regions.size() - 1; i >= 0; i--)
      if (regions[i].owner == owner) regions.delete(i);
  endfunction

  function void revoke_all();
    regions.delete();
  endfunction

  function bit writable(longint unsigned address);
    foreach (regions[i])
      if (address >= regions[i].low && address < regions[i].high) return 1'b1;
    return 1'b0;
  endfunction
endclass
