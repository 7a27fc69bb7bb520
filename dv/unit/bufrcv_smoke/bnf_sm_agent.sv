// bnf_sm_agent: base of the cycle-based agents. Every cycle the test calls drive() at the falling
// clock edge (outputs for the coming rising edge) and sample() 4 ns later, when all combinational
// paths have settled: a valid and ready seen in sample() is the transfer of the next rising edge.
virtual class bnf_sm_agent;
  bnf_sm_store st;
  int unsigned rs;

  function new(bnf_sm_store st, int unsigned seed);
    this.st = st;
    this.rs = seed;
  endfunction

  // Deterministic pseudo-random numbers (linear congruential), one stream per agent.
  function int unsigned rnd(int unsigned n);
    rs = rs * 32'd1103515245 + 32'd12345;
    return (rs >> 8) % n;
  endfunction

  // True with probability pct percent, always in the test's measurement phase.
  function bit chance(int unsigned pct);
    return st.perf || (rnd(100) < pct);
  endfunction

  // A reset of the design under traffic: forget every transfer in flight.
  virtual function void reset_state();
  endfunction

  pure virtual function void drive();
  pure virtual function void sample ();
endclass
