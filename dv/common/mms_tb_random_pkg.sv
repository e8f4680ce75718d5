// Seeded xorshift generator of the testbenches, so that every simulator draws the same stimulus
package mms_tb_random_pkg;

  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  // Each testbench mixes its seed with its own constants, which keeps the draws of its released seeds
  function automatic void rng_seed_with(int unsigned seed, bit [31:0] upper, bit [63:0] mask);
    rng_state = {upper, seed} ^ mask;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

endpackage
