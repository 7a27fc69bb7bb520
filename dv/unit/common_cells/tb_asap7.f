bnf_cc_result.sv
bnf_cc_ram_test.sv
bnf_common_cells_asap7_tb.sv
