// RANDOM NUMBERS
// A xorshift generator, so that a seed gives the same stimulus in every simulator.
int unsigned rng_state = 32'h2545_F491;

function automatic void rng_seed(int unsigned base, int unsigned seed,
                                 int unsigned step = 32'h0100_0193);
  rng_state = base ^ (seed * step);
  if (rng_state == 0) begin
    rng_state = 1;
  end
endfunction

function automatic int unsigned rnd();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 17);
  rng_state = rng_state ^ (rng_state << 5);
  return rng_state;
endfunction

function automatic int rnd_range(int lo, int hi);
  return lo + int'(rnd() % unsigned'(hi - lo + 1));
endfunction

function automatic bit chance(int unsigned percent);
  return (rnd() % 100) < percent;
endfunction
