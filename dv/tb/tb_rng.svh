class tb_rng;
  local bit [63:0] state;

  function new(longint unsigned seed, longint unsigned stream);
    state = (64'(seed) * 64'h9E37_79B9_7F4A_7C15) ^ (64'(stream) * 64'hD1B5_4A32_D192_ED03) ^ 64'h5DEE_CE66_D1CE_4E5B;
    if (state == 64'd0) state = 64'd1;
    repeat (8) void'(next());
  endfunction

  // xorshift64*
  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    bit [63:0] span;
    if (high <= low) return low;
    span = 64'(high - low) + 64'd1;
    return low + 32'(next() % span);
  endfunction

  function bit chance(int unsigned percent);
    return 32'(next() % 64'd100) < percent;
  endfunction

  function bit [7:0] byte_value();
    bit [63:0] value = next();
    return value[47:40];
  endfunction
endclass
