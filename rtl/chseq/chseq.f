+incdir+.
bnf_chseq_gen_tab_arr.v
bnf_chseq_gen_tab_ctl.v
bnf_chseq_gen.v
bnf_chseq_ctx_busy.v
bnf_chseq_ctx_slot.v
bnf_chseq_ctx_susp.v
bnf_chseq_ctx_rpt.v
bnf_chseq_ctx_op.v
bnf_chseq_ctx_swp.v
bnf_chseq_ctx_flow.v
bnf_chseq_ctx.v
bnf_chseq_die.v
bnf_chseq_rlt.v
bnf_chseq_bus.v
bnf_chseq_ret.v
bnf_chseq_done.v
bnf_chseq_slot_lane.v
bnf_chseq_slot.v
bnf_chseq.v
