// bnf_rand: a seeded random stream (SplitMix64) for stimulus, latencies and backpressure.
//
// Every component owns one, seeded from the test seed and a component number, so a run is
// reproduced exactly by its seed and does not depend on the simulator's random generator.
class bnf_rand;

  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
  endfunction

  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned next32();
    return int'(next64() >> 32);
  endfunction

  // Uniform in [lo, hi] (hi >= lo).
  function int range(int lo, int hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'(next64() % span);
  endfunction

  // True with probability pct percent.
  function bit chance(int pct);
    return range(0, 99) < pct;
  endfunction

  function byte unsigned byte8();
    return byte'(next64() >> 56);
  endfunction

endclass
