bnf_ldpc_ctab.v
bnf_ldpc_col_unpack.v
bnf_ldpc_col_pack.v
bnf_ldpc_enc.v
bnf_ldpc_bf_syn.v
bnf_ldpc_bf_ingest.v
bnf_ldpc_bf_pass.v
bnf_ldpc_bf_wb.v
bnf_ldpc_bf_ctl.v
bnf_ldpc_bf_store.v
bnf_ldpc_bf.v
// min-sum files below
bnf_ldpc_ms_ctab.v
bnf_ldpc_ms_fetch.v
bnf_ldpc_ms_issue.v
bnf_ldpc_ms_post.v
bnf_ldpc_ms_node.v
bnf_ldpc_ms_wr.v
bnf_ldpc_ms_ctx.v
bnf_ldpc_ms_load.v
bnf_ldpc_ms_out.v
bnf_ldpc_ms.v
