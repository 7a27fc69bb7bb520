// Lint waivers of the testbench for make lint (Verilator -Wall on the top-level testbench with
// the RTL and every bound checker), one rule and one group of files per waiver, each with its
// reason. The RTL's own waivers (lint/verilator.vlt) are read with these.
`verilator_config

// BLKSEQ in the bound checkers: the checkers are never synthesized; their clocked processes
// build reference models (queues, shadow memories, counters) step by step in blocking order,
// each model written by one process only and read by its assertions after the edge.
lint_off -rule BLKSEQ -file "*dv/checkers/*"

// SYNCASYNCNET: the bound checkers sample the resets in their clocked assertions (for example
// "while the reset input is low the synchronized reset is low"); the RTL itself uses each reset
// only asynchronously, and the RTL lint, which reads no checker, does not report it.
lint_off -rule SYNCASYNCNET

// WIDTHEXPAND, WIDTHTRUNC in the class-based code (environment, tests, reference model,
// covergroups): it computes in int and longint, passes enumerations and narrow localparams to
// int arguments and tests masked ints in conditions, as the language's integer rules define;
// the width of a hardware signal is checked where it meets the design (interfaces, checkers).
lint_off -rule WIDTHEXPAND -file "*/env/bnf_*.sv"
lint_off -rule WIDTHTRUNC -file "*/env/bnf_*.sv"
lint_off -rule WIDTHEXPAND -file "*/tests/bnf_*.sv"
lint_off -rule WIDTHTRUNC -file "*/tests/bnf_*.sv"
lint_off -rule WIDTHEXPAND -file "*/model/bnf_*.sv"
lint_off -rule WIDTHTRUNC -file "*/model/bnf_*.sv"
lint_off -rule WIDTHEXPAND -file "*/coverage/bnf_cov.sv"

// VARHIDDEN in the class-based code: constructors and setters name their arguments after the
// properties they set (this.x = x), and covergroup sample arguments after the fields they
// cover; the language resolves both.
lint_off -rule VARHIDDEN -file "*/env/bnf_*.sv"
lint_off -rule VARHIDDEN -file "*/tests/bnf_*.sv"
lint_off -rule VARHIDDEN -file "*/model/bnf_*.sv"
lint_off -rule VARHIDDEN -file "*/coverage/bnf_cov.sv"

// UNUSEDSIGNAL and UNDRIVEN in the class-based code: Verilator 5.052 does not follow reads and
// writes through class handles (it reports bnf_firmware's code_loaded unused, which the
// reference model reads through its firmware handle, and every field of bnf_desc undriven,
// which the environment sets through the descriptor handle), and it reports the unused upper
// bits of every int that holds a narrower field.
lint_off -rule UNUSEDSIGNAL -file "*/env/bnf_*.sv"
lint_off -rule UNDRIVEN -file "*/env/bnf_*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tests/bnf_*.sv"
lint_off -rule UNUSEDSIGNAL -file "*/model/bnf_*.sv"

// UNUSEDSIGNAL in the covergroup class: the members and locals that Verilator generates for
// every covergroup (option, type_option, __Vint, the locals of get_coverage).
lint_off -rule UNUSEDSIGNAL -file "*/coverage/bnf_cov.sv"

// UNUSEDSIGNAL in the interfaces: an interface carries every signal of its bus and its clocking
// block; each driver or monitor uses only its side of it.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/bnf_*_if.sv"

// UNUSEDSIGNAL, UNUSEDPARAM in the bound checkers: a checker takes the parameter list of the
// unit it is bound to, and its ports name whole buses of which a check reads some bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/*"
lint_off -rule UNUSEDPARAM -file "*dv/checkers/*"

// UNUSEDPARAM in the testbench's configuration package: it includes the configuration file
// whole (rtl/include) and defines the register map's constants; each test uses some of them.
lint_off -rule UNUSEDPARAM -file "*dv/tb/bnf_tb_cfg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/include/bnf_cfg_*.vh"


// COVERIGN in the covergroups: Verilator 5.052 does not implement the explicit bins of a cross
// and counts every combination; the ignore_bins of the crosses state the combinations that no
// correct run makes, and the coverage read-out (dv/coverage/cov_report.py) reads them from the
// source, leaves them out of the totals and fails when one of them is hit.
lint_off -rule COVERIGN -file "*/coverage/bnf_cov.sv"
