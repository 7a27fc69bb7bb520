+incdir+.
bnf_sched_ins.v
bnf_sched_ent.v
bnf_sched_queue.v
bnf_sched_pick.v
bnf_sched_age.v
bnf_sched_susp.v
bnf_sched_rtrk.v
bnf_sched_dnin.v
bnf_sched_rpt.v
bnf_sched_opreg.v
bnf_sched_pair_walk.v
bnf_sched_pair.v
bnf_sched_chain.v
bnf_sched_dep.v
bnf_sched.v
