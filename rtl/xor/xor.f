// Cross-die XOR parity engine (paths relative to this file).
bnf_xor_store.v
bnf_xor_state.v
bnf_xor.v
bnf_xor_rb_ar.v
bnf_xor_rb_ctx.v
bnf_xor_rb.v
