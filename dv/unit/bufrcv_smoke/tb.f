+incdir+.
bnf_bufrcv_smoke_if.sv
bnf_bufrcv_smoke_pkg.sv
bnf_bufrcv_smoke_tb.sv
