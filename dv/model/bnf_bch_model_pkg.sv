// Imports of the outer BCH code reference model (C++, dv/model/bnf_bch_model.cpp and
// bnf_bch_dpi.cpp; compile both with the codec model's bnf_codec_model.cpp and
// bnf_model_dpi.cpp, whose bit workspaces hold the sectors: import bnf_model_pkg for them).
//
// ws: bit workspace 0..15, information-part bit n in word n / 32 bit n % 32.
// t: the code's strength, 0 (BCH off) to T_MAX. The configuration starts at enterprise-8ch
// (W 128, T_MAX 8). Used by the top-level reference model (bnf_tlm_model, bnf_tlm_bch).
package bnf_bch_model_pkg;

  // W and T_MAX of the configuration; 0 = ok.
  import "DPI-C" function int bnf_m_bch_config(
    input int w,
    input int t_max
  );
  // Product in GF(2^15) with x^15 + x + 1.
  import "DPI-C" function int bnf_m_bch_gf_mul(
    input int a,
    input int b
  );
  // Coefficient i of x^i of the generator polynomial g_t.
  import "DPI-C" function int bnf_m_bch_gen_coef(
    input int t,
    input int i
  );
  // Parity of bits 0..K-1 of ws into its bits K..K+15t-1 (the page's sector layout).
  import "DPI-C" function void bnf_m_bch_encode(
    input int ws,
    input int t
  );
  // Decodes bits 0..K+15t-1 of ws and flips the corrected bits there;
  // 0 clean, 1 corrected, 2 failed.
  import "DPI-C" function int bnf_m_bch_decode(
    input int ws,
    input int t
  );
  // Odd syndrome S_(2i+1), i = 0..7, of the next engine job.
  import "DPI-C" function void bnf_m_bch_set_syn(
    input int i,
    input int v
  );
  // Engine job from the odd syndromes; 0 all zero, 1 corrected, 2 failed.
  import "DPI-C" function int bnf_m_bch_engine(input int t);
  // Fields of the last decode or engine job.
  import "DPI-C" function int bnf_m_bch_nz();
  // S_(2i+1), i = 0..T_MAX-1, zero above 2t (as syn_res_syn).
  import "DPI-C" function int bnf_m_bch_syn(input int i);
  // Register length L, locator degree, BM failure (L > t or degree != L).
  import "DPI-C" function int bnf_m_bch_len();
  import "DPI-C" function int bnf_m_bch_deg();
  import "DPI-C" function int bnf_m_bch_bm_fail();
  // Connection polynomial coefficient i = 0..2 T_MAX (lambda_0 = 1).
  import "DPI-C" function int bnf_m_bch_loc(input int i);
  // Roots inside the shortened code (the result's nerr) and their stream positions, ascending.
  import "DPI-C" function int bnf_m_bch_nroots();
  import "DPI-C" function int bnf_m_bch_root(input int k);

endpackage
