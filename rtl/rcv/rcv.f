bnf_rcv_evt.v
bnf_rcv_disp.v
bnf_rcv_rpt.v
bnf_rcv.v
