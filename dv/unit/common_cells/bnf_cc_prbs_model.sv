// bnf_cc_prbs_model: bit-serial model of the randomizer sequence, from its definition: a
// 23-bit Fibonacci LFSR with polynomial x^23 + x^18 + 1; each step outputs s[22], then
// s <= {s[21:0], s[22] ^ s[17]}; a zero seed is replaced by 1.
class bnf_cc_prbs_model;
  bit [22:0] s;

  function new();
    s = 23'h1;
  endfunction

  function void load(bit [22:0] seed);
    s = (seed == 0) ? 23'h1 : seed;
  endfunction

  // The next n output bits (bit 0 first) without advancing.
  function bit [255:0] peek(int n);
    bit [ 22:0] t = s;
    bit [255:0] o = '0;
    for (int k = 0; k < n; k++) begin
      o[k] = t[22];
      t = {t[21:0], t[22] ^ t[17]};
    end
    return o;
  endfunction

  function void advance(int n);
    for (int k = 0; k < n; k++) begin
      s = {s[21:0], s[22] ^ s[17]};
    end
  endfunction
endclass
