// Lint waivers for make lint, one per line, each with its reason.
`verilator_config
// The behavioural integrated clock gate holds its enable in a latch while clk is high: the one
// intended latch of the design.
lint_off -rule LATCH -file "*rtl/common/bnf_clk_gate.v"
// Every unit includes the shared encodings file whole and uses only the encodings of its own
// interfaces; the localparams it does not use are not a defect of that unit.
lint_off -rule UNUSEDPARAM -file "*rtl/include/bnf_defs.vh"
