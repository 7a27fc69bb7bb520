// bnf_gls_cfg_pkg: the configuration of the synthesized netlist that the gate-level run
// simulates (boot-2ch, the one that make gls takes), for the gate-level shell of bnf_top.
package bnf_gls_cfg_pkg;

  `include "bnf_cfg_boot.vh"

endpackage
