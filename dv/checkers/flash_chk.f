bnf_chseq_chk.sv
bnf_chseq_ctx_chk.sv
bnf_chseq_gen_chk.sv
bnf_phy_adapter_chk.sv
bnf_phy_engine_chk.sv
bnf_phy_core_chk.sv
bnf_phy_wpath_chk.sv
bnf_phy_rpath_chk.sv
