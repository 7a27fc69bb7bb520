bnf_sync_bit.v
bnf_sync_pulse.v
bnf_rst_sync.v
bnf_fifo_sync.v
bnf_fifo_async.v
bnf_ram_1p.v
bnf_ram_1p_macro.v
bnf_ram_2p.v
bnf_ram_2p_macro.v
bnf_clk_gate.v
bnf_arb_rr.v
bnf_arb_prio.v
bnf_rotator.v
bnf_crc32.v
bnf_prbs.v
bnf_credit_cnt.v
bnf_popcount.v
bnf_or_tree.v
