// Outer BCH units (paths relative to this file), part of rtl/bnf.f.
+incdir+.
bnf_bch_gf_mul.v
bnf_bch_gf_cmul.v
bnf_bch_enc.v
bnf_bch_syn.v
bnf_bch_bm.v
bnf_bch_chien.v
bnf_bch_eng.v
bnf_bch_join.v
bnf_bch_rd.v
