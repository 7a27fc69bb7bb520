bnf_chk_pkg.sv
bnf_sync_bit_chk.sv
bnf_sync_pulse_chk.sv
bnf_rst_sync_chk.sv
bnf_fifo_sync_chk.sv
bnf_fifo_async_chk.sv
bnf_ram_1p_chk.sv
bnf_ram_2p_chk.sv
bnf_clk_gate_chk.sv
bnf_arb_rr_chk.sv
bnf_arb_prio_chk.sv
bnf_rotator_chk.sv
bnf_crc32_chk.sv
bnf_prbs_chk.sv
bnf_credit_cnt_chk.sv
bnf_popcount_chk.sv
bnf_or_tree_chk.sv
