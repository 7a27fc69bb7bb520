bnf_ldpc_soft.v
