// Lint waivers for make lint, one per line, each with its reason.
`verilator_config
// The behavioural integrated clock gate holds its enable in a latch while clk is high: the one
// intended latch of the design.
lint_off -rule LATCH -file "*rtl/common/bnf_clk_gate.v"
// UNUSEDPARAM for the shared encodings (rtl/include/bnf_defs.vh): every unit includes that file
// whole and uses only the encodings of its own interfaces. A -file pattern here does not reach
// the declarations of an included file, so that waiver is written as a lint_off / lint_on pair
// around the file's contents, with this reason repeated in its header.
