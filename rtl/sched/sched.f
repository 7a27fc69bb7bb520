+incdir+.
bnf_sched_pick.v
bnf_sched.v
