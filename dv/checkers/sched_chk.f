bnf_sched_chk.sv
bnf_sched_dnin_chk.sv
bnf_sched_susp_chk.sv
bnf_sched_pair_chk.sv
bnf_sched_ent_chk.sv
bnf_sched_dep_chk.sv
