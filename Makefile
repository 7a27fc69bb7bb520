# Basalt-NFC build: lint, test, elab (per-landing CI), synth, pnr.
#
#   make lint     Verilator -Wall and slang on each configuration, Verible format check
#   make test     every self-checking unit and top-level test; prints "N passed, N failed"
#   make elab     Yosys reads the design per configuration: no latch, loop, undriven or
#                 multiply driven net
#   make test-<name>   one test (see `make list-tests`)
#   make synth    ORFS synthesis on ASAP7, unit by unit, and WC/BC static timing of the netlists
#                 (syn/synth.mk; reports under $(BUILD)/synth, summary in $(BUILD)/synth/summary.txt)
#
# BUILD selects the build folder; JOBS the compile parallelism.

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
CONFIGS    := enterprise boot
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

# A configuration is a localparam include file; its values become -G overrides of bnf_top.
cfg_file   = rtl/include/bnf_cfg_$(1).vh
cfg_gflags = $(shell sed -n 's/^ *localparam *integer *\([A-Z0-9_]*\) *= *\([0-9]*\);.*/-G\1=\2/p' \
               $(call cfg_file,$(1)))

RTL_F      := rtl/bnf.f
VL_COMMON  := -Irtl/include --x-assign unique --x-initial unique
VL_SIM     := $(VL_COMMON) --binary --timing --assert -j $(JOBS) -Wno-fatal \
              -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
RUN_FLAGS  := +verilator+rand+reset+2

UNIT_TESTS :=
TOP_TESTS  :=
PREBUILD   :=
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/model/model.mk
-include dv/tests/top.mk
-include dv/formal/formal.mk
-include syn/synth.mk

.PHONY: all lint test elab list-tests prebuild clean
all: lint test elab

list-tests:
	@echo $(UNIT_TESTS) $(TOP_TESTS)

# Shared simulation models (one per configuration) are built before the tests run in parallel.
prebuild: $(PREBUILD)

test:
	@$(PYTHON) dv/run_tests.py --make "$(MAKE)" --build $(BUILD) $(UNIT_TESTS) $(TOP_TESTS)

lint:
	@$(PYTHON) lint/run_lint.py --build $(BUILD) $(foreach c,$(CONFIGS),--config $(c))

elab: $(foreach c,$(CONFIGS),elab-$(c))

define ELAB_RULE
.PHONY: elab-$(1)
elab-$(1):
	@mkdir -p $(BUILD)/elab/$(1)
	@$(YOSYS) -q -l $(BUILD)/elab/$(1)/yosys.log \
	  -p "read_slang -Irtl/include $(call cfg_gflags,$(1)) -F $(RTL_F) --top bnf_top; script syn/elab.ys" \
	  || { echo "elab $(1): FAILED (see $(BUILD)/elab/$(1)/yosys.log)"; exit 1; }
	@echo "elab $(1): passed"
endef
$(foreach c,$(CONFIGS),$(eval $(call ELAB_RULE,$(c))))

clean:
	rm -rf $(BUILD)
