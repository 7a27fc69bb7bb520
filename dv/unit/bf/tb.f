// Bit-flip decoder unit testbench (paths relative to this file): shared testbench classes, the
// tests and the tb top. The RTL, its bound checkers and the reference model come from unit.mk.
-F ../codec_common/codec_common.f
+incdir+.
bnf_bf_tb_pkg.sv
bnf_ldpc_bf_tb.sv
