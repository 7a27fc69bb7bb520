// Cross-die XOR context store unit testbench (paths relative to this file).
bnf_xor_tb_if.sv
bnf_xor_ref.sv
bnf_xor_test.sv
bnf_xor_tb.sv
