// Slot-credit pool unit testbench (paths relative to this file).
bnf_pool_tb_if.sv
bnf_pool_test.sv
bnf_pool_test_deadlock.sv
bnf_pool_tb.sv
