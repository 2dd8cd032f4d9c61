// 64-bit xorshift random numbers, included in a testbench module that declares longint unsigned
// rng_state and seeds it.

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545F4914F6CDD1D) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction
