// Lint waivers of the unit testbenches for make lint (Verilator -Wall on every unit testbench
// model with the sources and options of its build), one rule and one group of files per
// waiver, each with its reason. The RTL's waivers (lint/verilator.vlt) and the top-level
// testbench's (lint/verilator_tb.vlt) are read with these.
`verilator_config

// WIDTHEXPAND, WIDTHTRUNC, VARHIDDEN, UNUSEDSIGNAL, UNDRIVEN in the unit testbenches' test code
// (the classes of the drivers, monitors, reference models and tests, and the tasks of the
// module-based smoke tests): as in the top-level testbench (lint/verilator_tb.vlt), it computes
// in int and longint and passes narrow localparams and enumerations to int arguments; its
// constructors name their arguments after the properties they set; Verilator 5.052 does not
// follow reads and writes through class handles and virtual interfaces (it reports the
// interfaces' signals that the drivers write as undriven and those the monitors read as
// unused); and a testbench module connects every output of its unit, reading those its tests
// check. The width of a hardware signal is checked where it meets the design: the RTL lint, the
// top-level testbench lint and the bound checkers.
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"
lint_off -rule VARHIDDEN -file "*dv/unit/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/*"
lint_off -rule UNDRIVEN -file "*dv/unit/*"
lint_off -rule UNUSEDPARAM -file "*dv/unit/*"

// PROCASSINIT in the unit testbenches: their clocks and cycle counters are declared with their
// time-zero value and then toggled or counted by one process; never synthesized.
lint_off -rule PROCASSINIT -file "*dv/unit/*"

// PINCONNECTEMPTY in the unit testbenches: an output of the unit under test that no test of
// that testbench observes is left open by an explicit empty connection, so that the port list
// stays complete (a missing port is still reported, as PINMISSING).
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/*"

// BLKSEQ in the unit testbenches: their clocked processes build reference models step by step
// in blocking order (expected-value queues, shadow registers), each written by one process
// and read after the edge, as the bound checkers do.
lint_off -rule BLKSEQ -file "*dv/unit/*"

// ZERODLY in the unit testbenches: delays computed at run time from the clock periods and
// random phases of the test (all nonzero); Verilator cannot tell statically.
lint_off -rule ZERODLY -file "*dv/unit/*"
