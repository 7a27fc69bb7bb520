bnf_sched_chk.sv
