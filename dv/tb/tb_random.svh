// Seeded generator for bulk stimulus
class tb_random;
  protected longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  // Splitmix64
  function longint unsigned next();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % longint'(limit));
  endfunction

  function int between(int low, int high);
    if (high <= low) return low;
    return low + int'(below(high - low + 1));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // A child generator with its own sequence
  function tb_random split();
    tb_random child;
    child = new(next());
    return child;
  endfunction
endclass
