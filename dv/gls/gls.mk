# make gls: gate-level run of the synthesized boot-2ch netlist (included by the Makefile; Test
# plan, "Gate-level run"). Not part of the per-landing CI command.
#
#   make gls                 gls-xcheck, then every test of GLS_TESTS against the netlist;
#                            prints "gls: N passed, N failed" and the MEASURE lines
#   make gls-xcheck          Icarus, every flop and macro word X at start: after reset every
#                            control output of bnf_top is 0 or 1 (dv/gls/bnf_gls_xcheck_tb.v)
#   make gls-cells           the netlist rewritten for Verilator by Yosys (dv/gls/gls_cells.ys):
#                            each ASAP7 cell as the logic function of its Liberty view
#   make gls-tb              the top-level testbench (bnf_tb) built against that netlist
#   make gls-top-<test>      one top-level test (bnf_tb) against the netlist (Verilator, random
#                            initial state), e.g. make gls-top-program_read
#
# GLS_NETLIST  the netlist of the whole bnf_top at boot-2ch (default: the one that
#              make synth SYNTH_CFG=boot SYNTH_MODE=top writes)
# GLS_CELL_DIR the ASAP7 standard-cell models (*RVT*.v, empty.v), read where they lie (gls-xcheck)
# GLS_LIB_DIR  the ASAP7 Liberty views: one standard-cell file per library of GLS_LIB_KINDS and the
#              fakeram7 / fakeregfile macros (gls-cells)
# GLS_TIMEOUT  seconds a test run may take before it fails (default 5400)
# GLS_ARGS     plusargs added to every test run
# GLS_VL_FLAGS Verilator options added to the testbench build
# GLS_TIME     GNU time, for the peak memory of gls-cells and gls-tb (missing: "not measured")
# The fakeram7 / fakeregfile macros simulate through the project's models in dv/gls/fakeram.
# Everything is built and written under $(BUILD)/gls (logs in $(BUILD)/gls/logs).

GLS_NETLIST  ?= $(BUILD)/synth/bnf_top/results/asap7/bnf_top/base/1_2_yosys.v
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_TIMEOUT  ?= 5400
GLS_ARGS     ?=
GLS_VL_FLAGS ?=
IVERILOG     ?= iverilog
VVP          ?= vvp
GLS_DIR      := $(BUILD)/gls
# test:seed (the seeds of the same tests at RTL, dv/tests/top.mk). suspend_soft walks the whole
# recovery ladder on one codeword: bit-flip, hard min-sum, every retry step, soft min-sum.
GLS_TESTS    ?= program_read:1 suspend_soft:34
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_FAKERAM  := $(sort $(wildcard dv/gls/fakeram/*.v))
# The libraries of the cells the netlists use, RVT, typical corner (a cell's function is the
# same in every corner's view).
GLS_LIB_KINDS := AO INVBUF OA SIMPLE SEQ
GLS_CELLS_DIR := $(GLS_DIR)/cells
GLS_NL_FUNC   := $(GLS_CELLS_DIR)/bnf_top_netlist.v
# Peak memory of a step: GNU time's maximum resident size of the step's largest process (not the
# sum of processes running at once); "not measured" where /usr/bin/time is missing.
GLS_TIME      ?= /usr/bin/time
# The checkers that read only bnf_top's ports; every other bound checker reads internal names.
GLS_CHK      := dv/checkers/bnf_chk_pkg.sv dv/checkers/bnf_axi_protocol_chk.sv \
                dv/checkers/bnf_apb_protocol_chk.sv
# The include folders of the RTL lists (the testbench includes the units' encodings).
GLS_INC      := $(addprefix -I,$(patsubst %/,%,$(sort $(dir $(wildcard rtl/*/*.vh)))))
GLS_VL_WAIVE := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-lint -Wno-style
gls_name      = $(word 1,$(subst :, ,$(1)))
gls_seed      = $(word 2,$(subst :, ,$(1)))

.PHONY: gls gls-xcheck gls-netlist gls-cells gls-tb
gls:
	@mkdir -p $(GLS_DIR)/logs
	@pass=0; fail=0; \
	for t in gls-xcheck $(foreach t,$(GLS_TESTS),gls-top-$(call gls_name,$(t))); do \
	  if $(MAKE) --no-print-directory $$t; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "gls: $$t FAILED"; fi; \
	done; \
	echo "gls: $$pass passed, $$fail failed"; \
	grep -h '^MEASURE' $(GLS_DIR)/logs/gls_netlist.log $(GLS_DIR)/logs/gls_xcheck.log \
	  $(GLS_DIR)/logs/gls_cells.log $(GLS_DIR)/logs/gls_tb_build.log \
	  $(foreach t,$(GLS_TESTS),$(GLS_DIR)/logs/$(call gls_name,$(t)).log) 2>/dev/null; \
	[ $$fail -eq 0 ]

# The netlist: present, of boot-2ch (port widths), every macro with a model. Cells are counted
# from the netlist's instances.
gls-netlist:
	@mkdir -p $(GLS_DIR)/logs
	@nl=$(GLS_NETLIST); log=$(GLS_DIR)/logs/gls_netlist.log; : > $$log; \
	if [ ! -f "$$nl" ]; then \
	  echo "gls: FAILED: no netlist $$nl: run make synth SYNTH_CFG=boot SYNTH_MODE=top first" \
	    "(or set GLS_NETLIST)" | tee -a $$log; exit 1; fi; \
	grep -q '^module bnf_top(' $$nl || { \
	  echo "gls: FAILED: $$nl holds no module bnf_top" | tee -a $$log; exit 1; }; \
	for p in 'input \[1:0\] phy_clk;' 'output \[63:0\] m_axi_wdata;' 'output \[3:0\] phy_ce_n;'; do \
	  grep -q "^ *$$p" $$nl || { echo "gls: FAILED: $$nl is not boot-2ch (no port \"$$p\")" \
	    | tee -a $$log; exit 1; }; done; \
	for m in $$(grep -oE '^ *(fakeram7|fakeregfile)_[0-9x]+ ' $$nl | sort -u); do \
	  [ -f dv/gls/fakeram/$$m.v ] || { \
	    echo "gls: FAILED: no simulation model of macro $$m in dv/gls/fakeram" | tee -a $$log; \
	    exit 1; }; \
	  echo "gls: macro $$m: $$(grep -cE "^ *$$m " $$nl) instances" | tee -a $$log; done; \
	cells=$$(grep -cE '^ *[A-Za-z0-9_]+_ASAP7_75t_R +[^ ]+ *\(' $$nl); \
	macros=$$(grep -cE '^ *(fakeram7|fakeregfile)_[0-9x]+ +[^ ]+ *\(' $$nl); \
	echo "MEASURE gls_netlist_cells $$cells standard cells, $$macros macros ($$nl)" | tee -a $$log

# (a) Icarus from X: the netlist as synthesized (module bnf_top) with the platform's cell models
# and the macro models.
gls-xcheck: gls-netlist
	@mkdir -p $(GLS_DIR)/xcheck
	@log=$(GLS_DIR)/logs/gls_xcheck.log; : > $$log; \
	for f in $(GLS_CELLS); do [ -f "$$f" ] || { \
	  echo "gls: FAILED: missing ASAP7 cell model $$f (GLS_CELL_DIR, FLOW_HOME)" | tee -a $$log; \
	  exit 1; }; done; \
	[ $$(echo $(GLS_CELLS) | wc -w) -ge 6 ] || { \
	  echo "gls: FAILED: no ASAP7 *RVT*.v cell models in $(GLS_CELL_DIR)" | tee -a $$log; exit 1; }; \
	t0=$$(date +%s); \
	$(IVERILOG) -g2012 -o $(GLS_DIR)/xcheck/xcheck.vvp -s bnf_gls_xcheck_tb -Irtl/include \
	  dv/gls/bnf_gls_xcheck_tb.v $(GLS_NETLIST) $(GLS_FAKERAM) $(GLS_CELLS) \
	  > $(GLS_DIR)/xcheck/build.log 2>&1 || { grep -i error $(GLS_DIR)/xcheck/build.log | head; \
	  echo "TEST FAILED: gls_xcheck: Icarus build failed (see $(GLS_DIR)/xcheck/build.log)" \
	  | tee $$log; exit 1; }; \
	t1=$$(date +%s); \
	timeout -k 10 $(GLS_TIMEOUT) $(VVP) -n $(GLS_DIR)/xcheck/xcheck.vvp > $$log 2>&1; rc=$$?; \
	t2=$$(date +%s); \
	echo "MEASURE gls_xcheck_time build $$((t1 - t0)) s, run $$((t2 - t1)) s (make gls-xcheck)" \
	  >> $$log; \
	grep -E '^(GLS XCHECK|MEASURE|TEST )' $$log; \
	if [ $$rc -ne 0 ]; then echo "TEST FAILED: gls_xcheck: vvp exit $$rc (time-out or crash)"; \
	  exit 1; fi; \
	grep -q '^TEST PASSED: gls_xcheck' $$log && ! grep -q '^TEST FAILED' $$log || \
	  { grep -q '^TEST FAILED' $$log || echo "TEST FAILED: gls_xcheck: no result line"; exit 1; }

# (b) The netlist for Verilator (dv/gls/gls_cells.ys): the platform's cell models are UDP-based
# modules with specify blocks, one instance per cell, which Verilator did not finish verilating;
# Yosys replaces each cell by its Liberty function (internal gates; a flop cell as one flop with
# its asynchronous reset or set and no initial value, so Verilator's --x-initial unique gives it
# a random start), flattens and writes assigns and always blocks, module bnf_top_netlist. It
# fails on a cell without a function (the fakeram7 / fakeregfile macros stay black boxes and
# simulate through dv/gls/fakeram) and when the flops it writes are not as many as the netlist's
# flop cells. Run again when the netlist, its path or the script changed.
GLS_LIB_FILES  = $(foreach k,$(GLS_LIB_KINDS),\
                   $(wildcard $(GLS_LIB_DIR)/asap7sc7p5t_$(k)_RVT_TT_nldm_*.lib*))
GLS_MACRO_LIBS = $(wildcard $(GLS_LIB_DIR)/fakeram7_*.lib $(GLS_LIB_DIR)/fakeregfile_*.lib)
gls-cells: gls-netlist
	@mkdir -p $(GLS_CELLS_DIR)/stdcell $(GLS_CELLS_DIR)/macro $(GLS_DIR)/logs
	@d=$(abspath $(GLS_CELLS_DIR)); log=$(GLS_DIR)/logs/gls_cells.log; \
	nl=$$(readlink -f $(GLS_NETLIST)); \
	stamp="$$nl $$(stat -c '%s %Y' $$nl) $$(cksum < dv/gls/gls_cells.ys)"; \
	if [ -f $(GLS_NL_FUNC) ] && [ -f $$d/stamp ] && [ "$$(cat $$d/stamp)" = "$$stamp" ]; then \
	  echo "gls: $(GLS_NL_FUNC) is up to date with $$nl"; exit 0; fi; \
	: > $$log; rm -f $(GLS_NL_FUNC) $$d/stamp $$d/stdcell/* $$d/macro/*; \
	for k in $(GLS_LIB_KINDS); do \
	  n=$$(ls $(GLS_LIB_DIR)/asap7sc7p5t_$${k}_RVT_TT_nldm_*.lib* 2>/dev/null | wc -l); \
	  [ $$n -eq 1 ] || { echo "gls: FAILED: $$n Liberty files of the ASAP7 $$k RVT library in" \
	    "$(GLS_LIB_DIR) (GLS_LIB_DIR, FLOW_HOME), want one" | tee -a $$log; exit 1; }; done; \
	[ -n "$(GLS_MACRO_LIBS)" ] || { echo "gls: FAILED: no fakeram7 / fakeregfile Liberty files" \
	  "in $(GLS_LIB_DIR)" | tee -a $$log; exit 1; }; \
	ln -s $(GLS_LIB_FILES) $$d/stdcell/ && ln -s $(GLS_MACRO_LIBS) $$d/macro/ && \
	ln -sfn $$nl $$d/netlist.v || exit 1; \
	tm=; [ -x $(GLS_TIME) ] && tm="$(GLS_TIME) -f gls_peak_kb=%M -o $$d/yosys.mem"; \
	t0=$$(date +%s); \
	(cd $$d && $$tm $(YOSYS) -q -l yosys.log -s $(CURDIR)/dv/gls/gls_cells.ys) > $$d/yosys.out 2>&1; \
	rc=$$?; t1=$$(date +%s); \
	pk=$$(sed -n 's/^gls_peak_kb=\([0-9]*\)/\1/p' $$d/yosys.mem 2>/dev/null); \
	pk=$${pk:+$$((pk / 1024)) MB}; \
	if [ $$rc -ne 0 ]; then grep -E 'ERROR|Assertion' -A4 $$d/yosys.log $$d/yosys.out | head -20; \
	  echo "gls: FAILED: the netlist's conversion (dv/gls/gls_cells.ys, exit $$rc; see" \
	    "$$d/yosys.log)" | tee -a $$log; exit 1; fi; \
	nofn=$$(sed -n 's/^Ignoring cell \([^ ]*\) with missing function.*/\1/p' $$d/yosys.log | \
	  sort -u | tr '\n' ' '); \
	echo "gls: cells without a Liberty function, not read (none in the netlist, or the hierarchy" \
	  "check would have failed): $${nofn:-none}" | tee -a $$log; \
	ffs=$$(grep -cE '^ *(DFF|SDF|DHL|DLL|ICG|ASYNC_DFF)[A-Za-z0-9]*_ASAP7_75t_R +' $$nl); \
	fff=$$(sed -n 's/^\([0-9]*\) objects\./\1/p' $$d/ff_count.txt); \
	[ "$$ffs" = "$$fff" ] || { echo "gls: FAILED: the netlist has $$ffs flop and latch cells," \
	  "the converted one $${fff:-no count of its} flops and latches" | tee -a $$log; exit 1; }; \
	gates=$$(awk '/=== bnf_top_netlist ===/ {p = 1} p && $$2 ~ /^\$$_/ {n += $$1} \
	  END {print n + 0}' $$d/yosys.log); \
	echo "$$stamp" > $$d/stamp; \
	echo "MEASURE gls_cells_time $$((t1 - t0)) s, peak memory $${pk:-not measured}" \
	  "(Yosys, dv/gls/gls_cells.ys, make gls-cells)" | tee -a $$log; \
	echo "MEASURE gls_cells_gates $$gates internal gates and flops, $$fff of them flops (from" \
	  "$$ffs flop cells)" | tee -a $$log

# gls-cells checks the netlist on every run and converts it only when it changed.
$(GLS_NL_FUNC): gls-cells
	@true

# (c) The top-level testbench against the converted netlist: bnf_tb with BNF_GLS
# (dv/tb/bnf_tb.sv) and the gate-level shell; random initial state as at RTL
# (--x-assign/--x-initial unique, +verilator+rand+reset+2). The checkers bound to internal
# names, the decoder and ones-count monitors and the bus probes are left out (Test plan,
# "Gate-level run").
GLS_TB := $(GLS_DIR)/tb/Vbnf_tb
$(GLS_TB): $(GLS_NL_FUNC) $(TOP_DEPS) $(GLS_FAKERAM) dv/gls/bnf_top.sv dv/gls/bnf_gls_cfg_pkg.sv
	@mkdir -p $(@D) $(GLS_DIR)/logs
	@log=$(GLS_DIR)/logs/gls_tb_build.log; : > $$log; \
	tm1=; tm2=; [ -x $(GLS_TIME) ] && { tm1="$(GLS_TIME) -f gls_peak_kb=%M -o $(@D)/vl.mem"; \
	  tm2="$(GLS_TIME) -f gls_peak_kb=%M -o $(@D)/cxx.mem"; }; \
	t0=$$(date +%s); \
	$$tm1 $(VERILATOR) $(VL_SIM) $(TOP_VL) $(GLS_VL_WAIVE) $(GLS_VL_FLAGS) $(GLS_INC) \
	  -DBNF_CFG_BOOT -DBNF_GLS --top-module bnf_tb -Mdir $(@D) dv/gls/bnf_gls_cfg_pkg.sv \
	  dv/gls/bnf_top.sv $(GLS_NL_FUNC) $(GLS_FAKERAM) $(GLS_CHK) -F dv/tb/tb.f $(TOP_CPP) \
	  > $(@D)/build.log 2>&1 && t1=$$(date +%s) && \
	$$tm2 $(call vl_cxx,$(@D),bnf_tb) >> $(@D)/build.log 2>&1 || \
	{ grep -E '%Error|error:' $(@D)/build.log | head -20; \
	  echo "TEST FAILED: gls: testbench build failed (see $(@D)/build.log)" | tee -a $$log; \
	  exit 1; }; \
	t2=$$(date +%s); \
	pk1=$$(sed -n 's/^gls_peak_kb=\([0-9]*\)/\1/p' $(@D)/vl.mem 2>/dev/null); \
	pk2=$$(sed -n 's/^gls_peak_kb=\([0-9]*\)/\1/p' $(@D)/cxx.mem 2>/dev/null); \
	pk1=$${pk1:+$$((pk1 / 1024)) MB}; pk2=$${pk2:+$$((pk2 / 1024)) MB}; \
	echo "MEASURE gls_tb_build_time $$((t2 - t0)) s: Verilator $$((t1 - t0)) s, C++ compile" \
	  "$$((t2 - t1)) s (bnf_tb with the converted netlist, make gls-tb)" | tee -a $$log; \
	echo "MEASURE gls_tb_build_peak_memory Verilator $${pk1:-not measured}, C++ compile" \
	  "$${pk2:-not measured} (largest process; make gls-tb)" | tee -a $$log

gls-tb: $(GLS_TB)

# $(1) test, $(2) seed
define GLS_TOP_RULE
.PHONY: gls-top-$(1)
gls-top-$(1): $(GLS_TB)
	@mkdir -p $(GLS_DIR)/logs $(GLS_DIR)/cov
	@log=$(GLS_DIR)/logs/$(1).log; t0=$$$$(date +%s); \
	timeout -k 10 $(GLS_TIMEOUT) $(GLS_TB) $(RUN_FLAGS) +verilator+seed+$(2) \
	  +verilator+error+limit+100 +verilator+coverage+file+$(GLS_DIR)/cov/$(1).dat \
	  +TEST=$(1) +SEED=$(2) $(GLS_ARGS) > $$$$log 2>&1; rc=$$$$?; \
	echo "MEASURE gls_$(1)_time $$$$(( $$$$(date +%s) - t0 )) s (make gls-top-$(1), exit $$$$rc)" \
	  | tee -a $$$$log; \
	grep -E '^(MEASURE|TEST )' $$$$log | grep -v '_time ' ; \
	if [ $$$$rc -eq 124 ] || [ $$$$rc -eq 137 ]; then \
	  echo "TEST FAILED: gls-top-$(1): time-out after $(GLS_TIMEOUT) s"; exit 1; fi; \
	[ $$$$rc -eq 0 ] && grep -q '^TEST PASSED: $(1)' $$$$log || \
	  { grep -q '^TEST FAILED' $$$$log || \
	      echo "TEST FAILED: gls-top-$(1): exit $$$$rc, no result line"; exit 1; }
endef
$(foreach t,$(GLS_TESTS),$(eval $(call GLS_TOP_RULE,$(call gls_name,$(t)),$(call gls_seed,$(t)))))
