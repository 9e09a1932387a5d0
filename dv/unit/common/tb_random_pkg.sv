package tb_random_pkg;

  // own generator, so every simulator draws the same numbers for a seed
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic void rng_seed(input longint unsigned seed);
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic longint unsigned rng64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int rnd(input int low, input int high);
    longint unsigned span;
    span = longint'(high - low + 1);
    return low + int'((rng64() >> 16) % span);
  endfunction

  function automatic bit chance(input int percent);
    return rnd(0, 99) < percent;
  endfunction

endpackage
