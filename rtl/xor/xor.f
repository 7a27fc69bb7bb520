// Cross-die XOR parity engine (paths relative to this file).
bnf_xor_store.v
bnf_xor_state.v
bnf_xor.v
