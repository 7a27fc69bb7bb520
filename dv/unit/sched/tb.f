// Die scheduler unit testbench (paths relative to this file): interface, class package (with
// the ordering model of dv/model) and the tb top. The RTL and the common cells' bound checkers
// come from unit.mk.
+incdir+.
+incdir+../../model
bnf_sched_if.sv
bnf_sched_tb_pkg.sv
bnf_sched_tb.sv
