// Shared part of the codec unit testbenches (paths relative to this file).
+incdir+.
bnf_codec_tb_cfg_pkg.sv
bnf_tb_ctl_if.sv
bnf_tb_buf_if.sv
bnf_tb_ctab_if.sv
bnf_tb_hs_if.sv
bnf_tb_llr_if.sv
bnf_tb_apb_if.sv
bnf_codec_tb_pkg.sv
bnf_tb_regs.sv
bnf_tb_sim_dpi.cpp
