// Seeded xorshift generator of the testbenches, so that every simulator draws the same stimulus
package mms_tb_random_pkg;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  // Each testbench mixes its seed with its own constants, which keeps the draws of its released seeds
  function automatic void rng_seed_with(int unsigned seed, bit [31:0] upper, bit [63:0] mask);
    rng_state = {upper, seed} ^ mask;
    if (rng_state == 0) rng_state = 1;
  endfunction

  // One step of a generator's state
  function automatic int unsigned rng_step(inout longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function automatic int unsigned rnd();
    return rng_step(rng_state);
  endfunction

  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // A generator of its own, for processes that draw at the same edge, where
  // simulators order them differently. Every call draws once.
  class mms_tb_random;
    longint unsigned state;

    function new(bit [31:0] upper, int unsigned seed, bit [63:0] mask);
      state = {upper, seed} ^ mask;
      if (state == 0) state = 1;
    endfunction

    function int unsigned rnd();
      return rng_step(state);
    endfunction

    function int rnd_range(int lo, int hi);
      int unsigned value = rnd();
      if (hi <= lo) return lo;
      return lo + int'(value % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return int'(rnd() % 100) < percent;
    endfunction
  endclass

endpackage
