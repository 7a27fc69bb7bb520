bnf_qm_wrr.v
bnf_qm_fetch.v
bnf_qm_intake.v
bnf_qm_disp.v
bnf_qm_ttab.v
bnf_qm_piece.v
bnf_qm_abort.v
bnf_qm_cpl.v
bnf_qm.v
