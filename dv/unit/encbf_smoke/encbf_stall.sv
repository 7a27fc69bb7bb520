// encbf_stall: random stall decision with a fixed probability in percent (fixed-seed $urandom).
class encbf_stall;
  int unsigned pct;

  function new(int unsigned pct);
    this.pct = pct;
  endfunction

  function bit stall();
    return ($urandom_range(99) < pct);
  endfunction
endclass
