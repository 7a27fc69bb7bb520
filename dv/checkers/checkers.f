-F common_chk.f
-F host_chk.f
-F sched_chk.f
-F flash_chk.f
-F bufrcv_chk.f
-F codec_chk.f
-F bch_chk.f
-F rlt_chk.f
bnf_axi_protocol_chk.sv
bnf_apb_protocol_chk.sv
bnf_phy_protocol_chk.sv
bnf_xor_cpl_chk.sv
-F xor_chk.f
