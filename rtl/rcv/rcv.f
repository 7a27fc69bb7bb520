+incdir+.
bnf_rcv_evt_sel.v
bnf_rcv_evt.v
bnf_rcv_disp.v
bnf_rcv_rpt.v
bnf_rcv_jobs.v
bnf_rcv_free.v
bnf_rcv.v
