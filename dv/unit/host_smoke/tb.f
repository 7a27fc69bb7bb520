bnf_hs_cfg_pkg.sv
bnf_hs_apb_if.sv
bnf_hs_axi_if.sv
bnf_hs_unit_if.sv
bnf_hs_pkg.sv
bnf_host_smoke_tb.sv
