// Codec register settings shared by a test, the reference model and the unit's configuration
// inputs: new() gives the specification's defaults ("LDPC codec: formats and algorithms", "Default
// settings"); a test changes fields, then apply_model() sets the model and the unit test drives the
// same values into the unit. Also the specification's error counts per code ("LDPC codec: formats
// and algorithms", "Decoding performance").
class bnf_tb_settings;
  int unsigned bf_max_iter;
  int unsigned bf_thr_w[3];
  int unsigned bf_thr_t[4];
  int unsigned ms_max_iter;
  int unsigned ms_offset;
  int unsigned ms_hard_mag;
  int unsigned ms_soft_mag[4];
  bit [2:0] soft_llr[8];

  function new();
    bf_max_iter = 12;
    bf_thr_w = '{48, 16, 10};
    bf_thr_t = '{4, 3, 3, 2};
    ms_max_iter = 20;
    ms_offset = 1;
    ms_hard_mag = 8;
    ms_soft_mag = '{1, 2, 5, 10};
    // SOFT_LLR[t], t = {b2, b1, b0}, value {sign, mag[1:0]}
    soft_llr = '{3'd3, 3'd4, 3'd0, 3'd4, 3'd1, 3'd5, 3'd0, 3'd7};
  endfunction

  function void apply_model();
    bnf_m_set_cfg(0, bf_max_iter);
    for (int i = 0; i < 3; i++) bnf_m_set_cfg(1 + i, bf_thr_w[i]);
    for (int i = 0; i < 4; i++) bnf_m_set_cfg(4 + i, bf_thr_t[i]);
    bnf_m_set_cfg(8, ms_max_iter);
    bnf_m_set_cfg(9, ms_offset);
    bnf_m_set_cfg(10, ms_hard_mag);
    for (int i = 0; i < 4; i++) bnf_m_set_cfg(11 + i, ms_soft_mag[i]);
    for (int i = 0; i < 8; i++) bnf_m_set_cfg(15 + i, int'(soft_llr[i]));
  endfunction

  // Bit errors per codeword that bit-flip decoding corrects (rate-0.903 codes: 20 per
  // 18,432-bit codeword); the higher-rate codes scale with their parity.
  static function int unsigned bf_errors(int unsigned m_b, int unsigned m_b0);
    return (20 * m_b + m_b0 - 1) / m_b0;
  endfunction

  // Bit errors per codeword that hard min-sum decoding corrects (rate-0.903 codes: 60).
  static function int unsigned ms_errors(int unsigned m_b, int unsigned m_b0);
    return (60 * m_b + m_b0 - 1) / m_b0;
  endfunction
endclass
