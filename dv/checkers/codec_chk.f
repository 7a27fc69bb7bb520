bnf_ldpc_ctab_chk.sv
bnf_ldpc_enc_chk.sv
bnf_ldpc_bf_chk.sv
bnf_ldpc_bf_pass_chk.sv
bnf_ldpc_bf_store_chk.sv
bnf_ldpc_ms_chk.sv
bnf_ldpc_ms_ctx_chk.sv
bnf_ldpc_ms_fetch_chk.sv
bnf_ldpc_ms_issue_chk.sv
bnf_ldpc_ms_out_chk.sv
bnf_ldpc_ms_post_chk.sv
bnf_ldpc_ms_wr_chk.sv
