bnf_bch_enc_chk.sv
bnf_bch_syn_chk.sv
bnf_bch_bm_chk.sv
bnf_bch_chien_chk.sv
bnf_bch_eng_chk.sv
bnf_bch_join_chk.sv
