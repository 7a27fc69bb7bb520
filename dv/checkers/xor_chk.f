// Bound checkers of the cross-die XOR parity engine (paths relative to this file).
bnf_xor_store_chk.sv
bnf_xor_state_chk.sv
bnf_dma_h2s_xor_chk.sv
bnf_xor_rb_chk.sv
