+incdir+.
bnf_chseq_gen.v
bnf_chseq_ctx.v
bnf_chseq.v
