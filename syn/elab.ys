# make elab: structural checks of the whole design after read_slang (run per configuration).
# Fails on a missing module, an unintended latch, a combinational loop, an undriven or a
# multiply driven net. The one intended latch is the clock-gate cell's enable latch
# (bnf_clk_gate, behavioural model of the integrated clock gate).
hierarchy -check -top bnf_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr bnf_clk_gate/* %d
stat -top bnf_top
