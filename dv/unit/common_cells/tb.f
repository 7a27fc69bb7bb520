bnf_cc_result.sv
bnf_cc_prbs_model.sv
bnf_cc_rotator_model.sv
bnf_cc_crc32_test.sv
bnf_cc_prbs_test.sv
bnf_cc_rotator_test.sv
bnf_cc_ram_test.sv
bnf_cc_fifo_sync_test.sv
bnf_cc_arb_rr_test.sv
bnf_cc_arb_prio_test.sv
bnf_cc_credit_cnt_test.sv
bnf_cc_popcount_test.sv
bnf_cc_or_tree_test.sv
bnf_cc_sync_pulse_test.sv
bnf_cc_rst_sync_test.sv
bnf_cc_clk_gate_test.sv
bnf_common_cells_tb.sv
