bnf_axi_slice_chk.sv
bnf_axi_mst_chk.sv
bnf_regs_chk.sv
bnf_regs_irq_chk.sv
bnf_regs_cnt_chk.sv
bnf_regs_die_chk.sv
bnf_regs_glob_chk.sv
bnf_regs_log_chk.sv
bnf_qm_wrr_chk.sv
bnf_qm_fetch_chk.sv
bnf_qm_intake_chk.sv
bnf_qm_disp_chk.sv
bnf_qm_ttab_chk.sv
bnf_qm_piece_chk.sv
bnf_qm_abort_chk.sv
bnf_qm_cpl_chk.sv
bnf_qm_chk.sv
