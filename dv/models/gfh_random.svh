// Seeded random source

class gfh_random;

  local u64_t state;

  function new(u64_t seed);
    state = 64'h9e37_79b9_7f4a_7c15 ^ (seed * 64'hbf58_476d_1ce4_e5b9);
    if (state == 0) state = 1;
    void'(next());
  endfunction

  // Draw 32 bits from xorshift64*
  function int unsigned next();
    u64_t product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  function int unsigned below(int unsigned bound);
    return bound == 0 ? 0 : next() % bound;
  endfunction

  function int range(int low, int high);
    return low + int'(below(int'(high - low + 1)));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function bit chance_per_mille(int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction

endclass
