// Imports of the codec reference model (C++, dv/model/bnf_codec_model.cpp and
// bnf_model_dpi.cpp; compile both with the testbench).
//
// ws: bit workspace 0..15, up to 32,768 bits as 32-bit words, bit n in word n / 32 bit n % 32.
// lw: LLR workspace 0..7, up to 32,768 3-bit values {sign, mag[1:0]}.
// code: model code index 0..3, loaded from a code-table image file (dv/tests/cases/*.hex).
// The codec registers start at the specification's default settings (the LDPC codec page).
package bnf_model_pkg;

  // 0 = ok.
  import "DPI-C" function int bnf_m_load_code(
    input int code,
    input string path
  );
  // field 0 z_log2, 1 m_b, 2 n_b, 3 k_b, 4 n_col, 5 n_row, 6 bch_t
  import "DPI-C" function int bnf_m_code_field(
    input int code,
    input int field
  );
  import "DPI-C" function void bnf_m_ws_clear(input int ws);
  import "DPI-C" function void bnf_m_ws_set(
    input int ws,
    input int idx,
    input int unsigned w
  );
  import "DPI-C" function int unsigned bnf_m_ws_get(
    input int ws,
    input int idx
  );
  import "DPI-C" function void bnf_m_lw_set(
    input int lw,
    input int n,
    input int v
  );
  import "DPI-C" function int bnf_m_lw_get(
    input int lw,
    input int n
  );
  // keys: 0 BF_MAX_ITER, 1..3 BF_THR_W0..2, 4..7 BF_THR_T0..3, 8 MS_MAX_ITER,
  // 9 MS_OFFSET, 10 MS_HARD_MAG, 11..14 MS_SOFT_MAG0..3, 15..22 SOFT_LLR0..7
  import "DPI-C" function void bnf_m_set_cfg(
    input int key,
    input int value
  );
  // ws_info: the K_b*Z information bits; ws_cw gets the whole N_b*Z codeword.
  import "DPI-C" function void bnf_m_encode(
    input int code,
    input int ws_info,
    input int ws_cw
  );
  // 1 if H*c = 0.
  import "DPI-C" function int bnf_m_check(
    input int code,
    input int ws_cw
  );
  // 1 = ok; ws_out gets the final hard bits of all N_b*Z bits (also on failure).
  import "DPI-C" function int bnf_m_bf_decode(
    input  int code,
    input  int ws_in,
    input  int ws_out,
    output int iter,
    output int flips
  );
  // {bit, 2'b00} per bit (the hard-job input of the min-sum decoder).
  import "DPI-C" function void bnf_m_hard_llr(
    input int code,
    input int ws,
    input int lw
  );
  // SOFT_LLR table.
  import "DPI-C" function void bnf_m_combine(
    input int code,
    input int ws0,
    input int ws1,
    input int ws2,
    input int lw
  );
  // 1 = ok; ws_out gets the final hard decisions of all N_b*Z bits (also on failure).
  // is_soft: 1 for a soft job (the argument cannot be named soft, a keyword).
  import "DPI-C" function int bnf_m_ms_decode(
    input  int code,
    input  int is_soft,
    input  int lw,
    input  int ws_out,
    output int iter
  );
  // zlib CRC-32 of the first nbytes bytes of ws (byte b = bits 8b..8b+7).
  import "DPI-C" function int unsigned bnf_m_crc32(
    input int ws,
    input int nbytes
  );
  // XOR the first nbits with the randomizer sequence from seed (seed rule in the LDPC codec page).
  import "DPI-C" function void bnf_m_randomize(
    input int ws,
    input int nbits,
    input int seed
  );
  // Flip nerr distinct bits among the first nbits, chosen from seed.
  import "DPI-C" function void bnf_m_rand_errors(
    input int ws,
    input int nbits,
    input int nerr,
    input int seed
  );

endpackage
