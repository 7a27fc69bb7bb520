// Soft-read channel of the min-sum tests: every bit has a threshold voltage
// v = (bit ? -1 : +1) + sigma * N(0, 1), drawn once per codeword (its per-bit reliability), and
// is read three times: read 0 at the nominal reference (bit = v < 0), read 1 at -delta and
// read 2 at +delta. The three reads go to three workspaces (the three slots of a soft job);
// the reference model's combiner maps each triple {b2, b1, b0} through SOFT_LLR.
class bnf_tb_soft_channel;
  real sigma;
  real delta;
  int unsigned n_hard_err;  // errors of read 0 in the last codeword

  function new(real sigma = 0.38, real delta = 0.3);
    this.sigma = sigma;
    this.delta = delta;
  endfunction

  static function real uniform();
    return (real'($urandom()) + 1.0) / 4294967297.0;
  endfunction

  static function real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function void read3(int ws_cw, int nbits, int ws0, int ws1, int ws2);
    bit [31:0] c;
    bit [31:0] r0;
    bit [31:0] r1;
    bit [31:0] r2;
    real v;
    bnf_m_ws_clear(ws0);
    bnf_m_ws_clear(ws1);
    bnf_m_ws_clear(ws2);
    n_hard_err = 0;
    for (int i = 0; i < nbits / 32; i++) begin
      c = bnf_m_ws_get(ws_cw, i);
      for (int b = 0; b < 32; b++) begin
        v = (c[b] ? -1.0 : 1.0) + sigma * gauss();
        r0[b] = (v < 0.0);
        r1[b] = (v < -delta);
        r2[b] = (v < delta);
      end
      n_hard_err += $countones(r0 ^ c);
      bnf_m_ws_set(ws0, i, r0);
      bnf_m_ws_set(ws1, i, r1);
      bnf_m_ws_set(ws2, i, r2);
    end
  endfunction
endclass
