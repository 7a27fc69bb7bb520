# make gls: gate-level run of the synthesized boot-2ch netlist (included by the Makefile; Test
# plan, "Gate-level run"). Not part of the per-landing CI command.
#
#   make gls                 gls-xcheck, then every test of GLS_TESTS against the netlist;
#                            prints "gls: N passed, N failed" and the MEASURE lines
#   make gls-xcheck          Icarus, every flop and macro word X at start: after reset every
#                            control output of bnf_top is 0 or 1 (dv/gls/bnf_gls_xcheck_tb.v)
#   make gls-top-<test>      one top-level test (bnf_tb) against the netlist (Verilator, random
#                            initial state), e.g. make gls-top-program_read
#
# GLS_NETLIST  the netlist of the whole bnf_top at boot-2ch (default: the one that
#              make synth SYNTH_CFG=boot SYNTH_MODE=top writes)
# GLS_CELL_DIR the ASAP7 standard-cell models (*RVT*.v, empty.v), read where they lie
# GLS_TIMEOUT  seconds a test run may take before it fails (default 5400)
# GLS_ARGS     plusargs added to every test run
# GLS_VL_FLAGS Verilator options added to the testbench build
# The fakeram7 / fakeregfile macros simulate through the project's models in dv/gls/fakeram.
# Everything is built and written under $(BUILD)/gls (logs in $(BUILD)/gls/logs).

GLS_NETLIST  ?= $(BUILD)/synth/bnf_top/results/asap7/bnf_top/base/1_2_yosys.v
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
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
GLS_NL_COPY  := $(GLS_DIR)/netlist/bnf_top_netlist.v
# The checkers that read only bnf_top's ports; every other bound checker reads internal names.
GLS_CHK      := dv/checkers/bnf_chk_pkg.sv dv/checkers/bnf_axi_protocol_chk.sv \
                dv/checkers/bnf_apb_protocol_chk.sv
# The include folders of the RTL lists (the testbench includes the units' encodings).
GLS_INC      := $(addprefix -I,$(patsubst %/,%,$(sort $(dir $(wildcard rtl/*/*.vh)))))
GLS_VL_WAIVE := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-lint -Wno-style
gls_name      = $(word 1,$(subst :, ,$(1)))
gls_seed      = $(word 2,$(subst :, ,$(1)))

.PHONY: gls gls-xcheck gls-netlist gls-tb
gls:
	@mkdir -p $(GLS_DIR)/logs
	@pass=0; fail=0; \
	for t in gls-xcheck $(foreach t,$(GLS_TESTS),gls-top-$(call gls_name,$(t))); do \
	  if $(MAKE) --no-print-directory $$t; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "gls: $$t FAILED"; fi; \
	done; \
	echo "gls: $$pass passed, $$fail failed"; \
	grep -h '^MEASURE' $(GLS_DIR)/logs/gls_netlist.log $(GLS_DIR)/logs/gls_xcheck.log \
	  $(GLS_DIR)/logs/gls_tb_build.log \
	  $(foreach t,$(GLS_TESTS),$(GLS_DIR)/logs/$(call gls_name,$(t)).log) 2>/dev/null; \
	[ $$fail -eq 0 ]

# The netlist and the models it needs: present, of boot-2ch (port widths), every macro with a
# model; then a copy with the module renamed bnf_top_netlist for the gate-level shell
# (dv/gls/bnf_top.sv). Cells are counted from the netlist's instances.
gls-netlist:
	@mkdir -p $(GLS_DIR)/netlist $(GLS_DIR)/logs
	@nl=$(GLS_NETLIST); log=$(GLS_DIR)/logs/gls_netlist.log; : > $$log; \
	if [ ! -f "$$nl" ]; then \
	  echo "gls: FAILED: no netlist $$nl: run make synth SYNTH_CFG=boot SYNTH_MODE=top first" \
	    "(or set GLS_NETLIST)" | tee -a $$log; exit 1; fi; \
	for f in $(GLS_CELLS); do [ -f "$$f" ] || { \
	  echo "gls: FAILED: missing ASAP7 cell model $$f (GLS_CELL_DIR, FLOW_HOME)" | tee -a $$log; \
	  exit 1; }; done; \
	[ $$(echo $(GLS_CELLS) | wc -w) -ge 6 ] || { \
	  echo "gls: FAILED: no ASAP7 *RVT*.v cell models in $(GLS_CELL_DIR)" | tee -a $$log; exit 1; }; \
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
	sed 's/^module bnf_top(/module bnf_top_netlist(/' $$nl > $(GLS_NL_COPY).tmp || exit 1; \
	if cmp -s $(GLS_NL_COPY).tmp $(GLS_NL_COPY); then rm -f $(GLS_NL_COPY).tmp; \
	else mv $(GLS_NL_COPY).tmp $(GLS_NL_COPY); fi; \
	cells=$$(grep -cE '^ *[A-Za-z0-9_]+_ASAP7_75t_R +[^ ]+ *\(' $$nl); \
	macros=$$(grep -cE '^ *(fakeram7|fakeregfile)_[0-9x]+ +[^ ]+ *\(' $$nl); \
	echo "MEASURE gls_netlist_cells $$cells standard cells, $$macros macros ($$nl)" | tee -a $$log

# (a) Icarus from X: the netlist as synthesized (module bnf_top) with the cell and macro models.
gls-xcheck: gls-netlist
	@mkdir -p $(GLS_DIR)/xcheck
	@log=$(GLS_DIR)/logs/gls_xcheck.log; t0=$$(date +%s); \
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

# (b) The top-level testbench against the netlist: bnf_tb with BNF_GLS (dv/tb/bnf_tb.sv) and
# the gate-level shell; random initial state as at RTL (--x-assign/--x-initial unique,
# +verilator+rand+reset+2). The checkers bound to internal names, the decoder and ones-count
# monitors and the bus probes are left out (Test plan, "Gate-level run").
GLS_TB := $(GLS_DIR)/tb/Vbnf_tb
$(GLS_TB): $(GLS_NL_COPY) $(TOP_DEPS) $(GLS_FAKERAM) dv/gls/bnf_top.sv dv/gls/bnf_gls_cfg_pkg.sv
	@mkdir -p $(@D) $(GLS_DIR)/logs
	@log=$(GLS_DIR)/logs/gls_tb_build.log; t0=$$(date +%s); \
	$(VERILATOR) $(VL_SIM) $(TOP_VL) $(GLS_VL_WAIVE) $(GLS_VL_FLAGS) $(GLS_INC) -DBNF_CFG_BOOT -DBNF_GLS \
	  --top-module bnf_tb -Mdir $(@D) dv/gls/bnf_gls_cfg_pkg.sv dv/gls/bnf_top.sv \
	  $(GLS_NL_COPY) $(GLS_FAKERAM) $(GLS_CELLS) $(GLS_CHK) -F dv/tb/tb.f $(TOP_CPP) \
	  > $(@D)/build.log 2>&1 && \
	$(call vl_cxx,$(@D),bnf_tb) >> $(@D)/build.log 2>&1 || \
	{ grep -E '%Error|error:' $(@D)/build.log | head -20; \
	  echo "TEST FAILED: gls: testbench build failed (see $(@D)/build.log)" | tee $$log; \
	  exit 1; }; \
	echo "MEASURE gls_tb_build_time $$(( $$(date +%s) - t0 )) s (Verilator and C++ compile of" \
	  "bnf_tb with the netlist, make gls-tb)" | tee $$log

# gls-netlist checks the netlist on every run and replaces the copy only when it changed.
$(GLS_NL_COPY): gls-netlist
	@true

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
