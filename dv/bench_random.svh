// Seeded random helpers of the unit benches

// Step the bench's 64-bit state and mix it
function automatic bit [63:0] rng_next();
  bit [63:0] mixed;
  rng_state += 64'h9e37_79b9_7f4a_7c15;
  mixed = rng_state;
  mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
  mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
  return mixed ^ (mixed >> 31);
endfunction

function automatic int unsigned below(int unsigned limit);
  if (limit == 0) return 0;
  return int'(rng_next() % 64'(limit));
endfunction

function automatic bit chance(int unsigned percent);
  return below(100) < percent;
endfunction
