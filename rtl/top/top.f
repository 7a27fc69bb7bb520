bnf_top.v
