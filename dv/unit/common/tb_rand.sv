// Seeded xorshift generator shared by the common-part checkers.
package tb_rand;

  class xorshift;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // True with a chance of percent in a hundred
    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

endpackage
