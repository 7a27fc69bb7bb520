# gls_cells.ys: the synthesized bnf_top netlist rewritten for Verilator, each ASAP7 standard cell
# replaced by the logic function of its Liberty view (Test plan, "Gate-level run"). Run by
# make gls-cells (dv/gls/gls.mk) in its build folder, which holds links to the inputs:
#   stdcell/*.lib*  the platform's standard-cell Liberty files (one per library)
#   macro/*.lib     the fakeram7 and fakeregfile macro Liberty files
#   netlist.v       the netlist (module bnf_top)
# Writes bnf_top_netlist.v (module bnf_top_netlist: assigns of Yosys's internal gates, a flop
# cell as an always block with its asynchronous reset or set, no initial values) and
# ff_count.txt (the number of flops and latches after the cells were replaced).
# A cell without a function for each output is not read (-ignore_miss_func), so the hierarchy
# check fails on any instance of it; the macros stay black boxes (their simulation models are
# the project's, dv/gls/fakeram); no other cell may be left after flattening, and no wire may
# be undriven. opt_dff drops reset and set inputs tied inactive, adds no enables or synchronous
# resets, and (-keepdc) keeps a flop whose input is constant, so that it still starts random.
read_liberty -ignore_miss_func stdcell/*.lib*
read_liberty -lib macro/*.lib
read_verilog netlist.v
hierarchy -check -top bnf_top
flatten -noscopeinfo
select -assert-none t:* t:$_* %d t:fakeram7_* %d t:fakeregfile_* %d
opt_expr
opt_dff -nodffe -nosdff -keepdc
opt_expr
opt_clean -purge
tee -q -o ff_count.txt select -count t:$_DFF* t:$_SDFF* t:$_ALDFF* t:$_DLATCH* t:$_SR_*
check -assert
rename bnf_top bnf_top_netlist
stat
write_verilog -noattr bnf_top_netlist.v
