# make pnr: the OpenROAD flow on ASAP7 from synthesis through detailed routing, unit by unit,
# then routed timing at both corners and syn/pnr_report.py (included by the Makefile).
#
#   make pnr                  every unit of PNR_UNITS (default: each module that bnf_top
#                             instantiates, once: the list of make synth), one after the other,
#                             then the report; fails if a flow step, the STA or a report check
#                             fails, and if any unit of bnf_top has no layout (also when
#                             PNR_UNITS names fewer units)
#   make pnr-unit-<module>    one unit: the flow to detailed routing, its final report, STA
#   make pnr-sta-<module>     STA of a unit's routed design only (no flow run)
#   make pnr-report           re-read the reports (no flow run)
#
# The same flow configuration (syn/config.mk) and SDC (syn/bnf_top.sdc) as `make synth`: each
# unit is the module bnf_top instantiates, with the parameters of its instance, its ports
# constrained as in `make synth`. PNR_CFG picks the configuration (boot, the smallest),
# PNR_CORES the flow's NUM_CORES (3). One unit runs at a time: a layout takes most of the
# machine's memory. Everything goes under $(BUILD)/pnr/<module>/ (the flow's logs, objects,
# reports, results; flow.log; sta/), the summary in $(BUILD)/pnr/summary.txt.

PNR_CFG   ?= boot
PNR_CORES ?= 3
PNR_UNITS ?= $(SYNTH_UNITS)
PNR_DIR   := $(BUILD)/pnr
PNR_ORFS   = env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory \
             -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONF) BNF_CFG=$(PNR_CFG) \
             NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report pnr-clean
pnr:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || \
	  { echo "pnr: FLOW_HOME does not name an OpenROAD flow (FAILED)"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_CFG): $(PNR_UNITS)"
	@$(MAKE) --no-print-directory -k -j1 $(addprefix pnr-unit-,$(PNR_UNITS)); rc=$$?; \
	  $(PYTHON) syn/pnr_report.py --dir $(PNR_DIR) --cfg $(PNR_CFG) $(PNR_UNITS) \
	    | tee $(PNR_DIR)/summary.txt; rr=$${PIPESTATUS[0]}; \
	  if [ $$rc -ne 0 ]; then echo "pnr: FAILED (a flow or STA run failed, see above)"; exit 1; fi; \
	  exit $$rr

pnr-report:
	@$(PYTHON) syn/pnr_report.py --dir $(PNR_DIR) --cfg $(PNR_CFG) $(PNR_UNITS) \
	  | tee $(PNR_DIR)/summary.txt; exit $${PIPESTATUS[0]}

pnr-clean:
	rm -rf $(PNR_DIR)

# One unit: the flow to detailed routing and its final report (incremental: the flow's make
# redoes only what changed), then STA of the routed design at both corners.
define PNR_UNIT_RULE
.PHONY: pnr-unit-$(1)
pnr-unit-$(1):
	@mkdir -p $(PNR_DIR)/$(1)/sta
	@echo "pnr $(1): flow (log $(PNR_DIR)/$(1)/flow.log)"
	@w=$(abspath $(PNR_DIR)/$(1)); \
	{ $(PNR_ORFS) BNF_UNIT=$(1) WORK_HOME=$$$$w route && \
	  $(PNR_ORFS) BNF_UNIT=$(1) WORK_HOME=$$$$w $$$$w/logs/asap7/$(1)/base/6_report.log; } \
	  > $(PNR_DIR)/$(1)/flow.log 2>&1 \
	  || { echo "pnr $(1): flow FAILED"; tail -n 30 $(PNR_DIR)/$(1)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-sta-$(1)

.PHONY: pnr-sta-$(1)
pnr-sta-$(1):
	@mkdir -p $(PNR_DIR)/$(1)/sta
	@r=$(abspath $(PNR_DIR)/$(1))/results/asap7/$(1)/base; \
	libs() { $(PNR_ORFS) BNF_UNIT=$(1) print-$$$$1_LIB_FILES | sed -n "s/^$$$$1_LIB_FILES: //p"; }; \
	wc=$$$$(libs WC); bc=$$$$(libs BC); \
	[ -n "$$$$wc" ] && [ -n "$$$$bc" ] || { echo "pnr $(1): no WC/BC_LIB_FILES"; exit 1; }; \
	echo "pnr $(1): STA WC BC"; \
	PNR_TOP=$(1) PNR_ODB=$$$$r/6_final.odb PNR_SDC=$$$$r/6_1_fill.sdc PNR_SPEF=$$$$r/6_final.spef \
	PNR_WC_LIBS="$$$$wc" PNR_BC_LIBS="$$$$bc" PNR_OUT=$(PNR_DIR)/$(1)/sta/paths.tsv \
	$(OPENROAD) -no_init -no_splash -exit syn/pnr_sta.tcl > $(PNR_DIR)/$(1)/sta/sta.log 2>&1 \
	  || { rm -f $(PNR_DIR)/$(1)/sta/paths.tsv; echo "pnr $(1): STA FAILED"; \
	       tail -n 20 $(PNR_DIR)/$(1)/sta/sta.log; exit 1; }
endef
$(foreach u,$(sort $(PNR_UNITS) $(SYNTH_UNITS)),$(eval $(call PNR_UNIT_RULE,$(u))))
