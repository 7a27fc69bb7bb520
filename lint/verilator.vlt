// Lint waivers for make lint, one per line, each with its reason.
`verilator_config
// The behavioural integrated clock gate holds its enable in a latch while clk is high: the one
// intended latch of the design.
lint_off -rule LATCH -file "*rtl/common/bnf_clk_gate.v"
