// Conversions between the reference model's bit workspaces (bit n in word n/32, bit n%32) and
// buffer words of W bits (codeword bit n in bit n%W of word n/W, "LDPC codec: formats and
// algorithms").
class bnf_tb_ws;
  typedef bit [W-1:0] word_t;

  static function word_t get_word(int ws, int w);
    word_t d;
    for (int i = 0; i < WS_PER_WORD; i++) d[32*i+:32] = bnf_m_ws_get(ws, w * WS_PER_WORD + i);
    return d;
  endfunction

  static function void set_word(int ws, int w, word_t d);
    for (int i = 0; i < WS_PER_WORD; i++) bnf_m_ws_set(ws, w * WS_PER_WORD + i, d[32*i+:32]);
  endfunction

  // Uniform random bits 0 .. nbits-1 (nbits a multiple of 32), zero above.
  static function void random_bits(int ws, int nbits);
    bnf_m_ws_clear(ws);
    for (int i = 0; i < nbits / 32; i++) bnf_m_ws_set(ws, i, $urandom());
  endfunction

  static function void fill(int ws, int nbits, bit [31:0] pattern);
    bnf_m_ws_clear(ws);
    for (int i = 0; i < nbits / 32; i++) bnf_m_ws_set(ws, i, pattern);
  endfunction

  static function void copy(int dst, int src, int nbits);
    bnf_m_ws_clear(dst);
    for (int i = 0; i < (nbits + 31) / 32; i++) bnf_m_ws_set(dst, i, bnf_m_ws_get(src, i));
  endfunction

  static function bit get_bit(int ws, int n);
    bit [31:0] d;
    d = bnf_m_ws_get(ws, n / 32);
    return d[n%32];
  endfunction

  static function void set_bit(int ws, int n, bit v);
    bit [31:0] d;
    d = bnf_m_ws_get(ws, n / 32);
    d[n%32] = v;
    bnf_m_ws_set(ws, n / 32, d);
  endfunction

  // Number of differing bits among the first nbits (a multiple of 32).
  static function int distance(int a, int b, int nbits);
    int n = 0;
    for (int i = 0; i < nbits / 32; i++) n += $countones(bnf_m_ws_get(a, i) ^ bnf_m_ws_get(b, i));
    return n;
  endfunction
endclass
