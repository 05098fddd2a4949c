class tb_random;
  local longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 64'h1;
  endfunction

  // Xorshift, so every simulator draws the same sequence from a case seed
  function longint unsigned next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // inclusive range
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + int'(next() % longint'(high - low + 1));
  endfunction

  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction
endclass
