bnf_chseq_chk.sv
bnf_chseq_die_chk.sv
bnf_chseq_bus_chk.sv
bnf_chseq_ret_chk.sv
bnf_chseq_done_chk.sv
bnf_chseq_slot_chk.sv
bnf_chseq_ctx_chk.sv
bnf_chseq_gen_chk.sv
bnf_chseq_rlt_chk.sv
bnf_phy_adapter_chk.sv
bnf_phy_engine_chk.sv
bnf_phy_core_chk.sv
bnf_phy_wpath_chk.sv
bnf_phy_rpath_chk.sv
