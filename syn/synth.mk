# make synth: ORFS synthesis on ASAP7 and pre-placement static timing (included by the Makefile).
#
#   make synth              every unit of bnf_top (SYNTH_MODE=units, the default), WC and BC STA,
#                           then syn/synth_report.py; fails if a check can't run or timing fails
#   make synth SYNTH_MODE=top        the whole bnf_top as one run instead
#   make synth-unit-<module>         one unit (e.g. synth-unit-bnf_chseq), flow and STA only
#   make synth-report                re-read the reports (no flow run)
#
# SYNTH_CFG picks the configuration (enterprise), SYNTH_JOBS how many units run at a time (2),
# SYNTH_CORES the flow's NUM_CORES (3). Everything goes under $(BUILD)/synth/<module>/ (the
# flow's logs, objects, reports, results), the STA reports under $(BUILD)/synth/<module>/sta/,
# the summary in $(BUILD)/synth/summary.txt.

OPENROAD    ?= openroad
SYNTH_CFG   ?= enterprise
SYNTH_MODE  ?= units
SYNTH_JOBS  ?= 2
SYNTH_CORES ?= 3
SYNTH_DIR   := $(BUILD)/synth
SYNTH_CONF  := $(abspath syn/config.mk)
# ORFS make without this Makefile's command-line variables (BUILD, JOBS, ...).
SYNTH_ORFS   = env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(SYNTH_CONF) BNF_CFG=$(SYNTH_CFG) NUM_CORES=$(SYNTH_CORES)

# Units: each module that bnf_top instantiates, once (a repeated instance, one channel's
# sequencer or PHY adapter, one bit-flip decoder, is synthesized once, with the parameters of
# its instance; see syn/config.mk).
SYNTH_UNITS ?= $(shell sed -n 's/^ *\(bnf_[a-z0-9_]*\) *[^ a-z0-9_].*/\1/p' rtl/top/bnf_top.v | awk '!s[$$0]++')
ifeq ($(SYNTH_MODE),top)
  SYNTH_TOPS := bnf_top
else
  SYNTH_TOPS := $(SYNTH_UNITS)
endif

.PHONY: synth synth-report synth-clean
synth:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "synth: FLOW_HOME does not name an OpenROAD flow (FAILED)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_CFG), $(SYNTH_MODE): $(SYNTH_TOPS)"
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(addprefix synth-unit-,$(SYNTH_TOPS)); \
	  rc=$$?; \
	  $(PYTHON) syn/synth_report.py --dir $(SYNTH_DIR) --cfg $(SYNTH_CFG) $(SYNTH_TOPS) \
	    | tee $(SYNTH_DIR)/summary.txt; rr=$${PIPESTATUS[0]}; \
	  if [ $$rc -ne 0 ]; then echo "synth: FAILED (a flow or STA run failed, see above)"; exit 1; fi; \
	  exit $$rr

synth-report:
	@$(PYTHON) syn/synth_report.py --dir $(SYNTH_DIR) --cfg $(SYNTH_CFG) $(SYNTH_TOPS) \
	  | tee $(SYNTH_DIR)/summary.txt; exit $${PIPESTATUS[0]}

synth-clean:
	rm -rf $(SYNTH_DIR)

# One unit: the flow's synthesis (incremental: the flow's make rebuilds only what changed), then
# STA of the netlist at both corners. The stack limit is raised first: with the default 8 MB
# Yosys crashes in a clean-up pass on the enterprise-8ch scheduler. Of the SDC, the flow's
# synthesis reads only the clock period (its clock_period.txt, which it remakes whenever the
# SDC is newer, and which then remakes the netlist): when the period it would write equals the
# one the netlist was made with, the file is passed to the flow's make as old (-o), so that a
# change of port delays or exceptions reruns the STA only.
define SYNTH_UNIT_RULE
.PHONY: synth-unit-$(1)
synth-unit-$(1):
	@mkdir -p $(SYNTH_DIR)/$(1)/sta
	@echo "synth $(1): flow (log $(SYNTH_DIR)/$(1)/flow.log)"
	@ulimit -s unlimited 2>/dev/null || true; \
	w=$(abspath $(SYNTH_DIR)/$(1)); cp=$$$$w/results/asap7/$(1)/base/clock_period.txt; \
	old=; \
	if [ -f $$$$cp ] && [ -f $$$$w/results/asap7/$(1)/base/1_2_yosys.v ]; then \
	  $(SYNTH_ORFS) BNF_UNIT=$(1) WORK_HOME=$$$$w SDC_FILE_CLOCK_PERIOD=$$$$w/clock_period.new \
	    $$$$w/clock_period.new > /dev/null 2>&1 && \
	  cmp -s $$$$w/clock_period.new $$$$cp && old="-o $$$$cp"; \
	  rm -f $$$$w/clock_period.new; \
	fi; \
	$(SYNTH_ORFS) BNF_UNIT=$(1) WORK_HOME=$$$$w $$$$old synth \
	  > $(SYNTH_DIR)/$(1)/flow.log 2>&1 \
	  || { echo "synth $(1): flow FAILED"; tail -n 30 $(SYNTH_DIR)/$(1)/flow.log; exit 1; }
	@nl=$(SYNTH_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v; \
	for corner in WC BC; do \
	  tsv=$(SYNTH_DIR)/$(1)/sta/paths_$$$$corner.tsv; \
	  if [ $$$$tsv -nt $$$$nl ] && [ $$$$tsv -nt syn/bnf_top.sdc ] && \
	     [ $$$$tsv -nt syn/synth_sta.tcl ]; then continue; fi; \
	  libs=$$$$($(SYNTH_ORFS) BNF_UNIT=$(1) print-$$$${corner}_LIB_FILES | \
	            sed -n "s/^$$$${corner}_LIB_FILES: //p"); \
	  [ -n "$$$$libs" ] || { echo "synth $(1): no $$$${corner}_LIB_FILES"; exit 1; }; \
	  lefs=$$$$(for v in TECH_LEF SC_LEF ADDITIONAL_LEFS; do \
	            $(SYNTH_ORFS) BNF_UNIT=$(1) print-$$$$v | sed -n "s/^$$$$v: //p"; done); \
	  [ -n "$$$$lefs" ] || { echo "synth $(1): no LEF files"; exit 1; }; \
	  dont=$$$$($(SYNTH_ORFS) BNF_UNIT=$(1) print-DONT_USE_CELLS | \
	            sed -n "s/^DONT_USE_CELLS: //p"); \
	  echo "synth $(1): STA $$$$corner"; \
	  SYN_TOP=$(1) SYN_CORNER=$$$$corner SYN_LIBS="$$$$libs" SYN_LEFS="$$$$lefs" \
	  SYN_DONT_USE="$$$$dont" SYN_NETLIST=$$$$nl \
	  SYN_SDC=syn/bnf_top.sdc SYN_OUT=$(SYNTH_DIR)/$(1)/sta \
	  $(OPENROAD) -no_init -no_splash -exit syn/synth_sta.tcl \
	    > $(SYNTH_DIR)/$(1)/sta/sta_$$$$corner.log 2>&1 \
	    || { rm -f $$$$tsv; echo "synth $(1): STA $$$$corner FAILED"; \
	         tail -n 20 $(SYNTH_DIR)/$(1)/sta/sta_$$$$corner.log; exit 1; }; \
	done
endef
$(foreach u,$(sort $(SYNTH_UNITS) bnf_top),$(eval $(call SYNTH_UNIT_RULE,$(u))))
