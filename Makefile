# Basalt-NFC build: lint, test, elab, formal (per-landing CI), synth, pnr.
#
#   make lint     Verilator -Wall and slang on each configuration, Verible format check
#   make test     every self-checking unit and top-level test; prints "N passed, N failed"
#   make elab     Yosys reads the design per configuration: no latch, loop, undriven or
#                 multiply driven net
#   make test-<name>   one test (see `make list-tests`)
#   make formal   SymbiYosys proofs, one target per task (dv/formal/formal.mk; in the CI command)
#   make coverage line and branch coverage of the RTL over the tests, with the covergroups
#                 (dv/coverage/cov.mk; not part of the per-landing CI)
#   make synth    ORFS synthesis on ASAP7, unit by unit, and WC/BC static timing of the netlists
#                 (syn/synth.mk; reports under $(BUILD)/synth, summary in $(BUILD)/synth/summary.txt)
#   make gls      gate-level run of the boot-2ch netlist of make synth SYNTH_CFG=boot
#                 SYNTH_MODE=top: reset from X in Icarus, top-level tests in Verilator
#                 (dv/gls/gls.mk; not part of the per-landing CI)
#   make pnr      ORFS layout on ASAP7 of boot-2ch, unit by unit, through detailed routing, and
#                 WC/BC routed timing (syn/pnr.mk; reports under $(BUILD)/pnr, summary in
#                 $(BUILD)/pnr/summary.txt; not part of the per-landing CI)
#
# BUILD selects the build folder; JOBS the parallelism of `make test` (test runs and builds
# together) and of a single build's C++ compile when make itself runs without -j. Under
# `make -j` every build and test run shares make's job slots instead (the CI command).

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
# Simulation models: Verilator writes the C++ (VL_SIM, a few verilation threads), then
# $(call vl_cxx,<Mdir>,<top module>) compiles it as a sub-make, so that its compile jobs share the
# job slots of the make that runs it (-j$(JOBS) when that make has none). The evaluation code is
# compiled at VL_OPT_FAST, the rest at VL_OPT_SLOW. -O1 for both costs the least build and run
# time together: measured on the boot-2ch top-level testbench, -O2 triples the compile time for
# 5% faster runs, and -O0 on the rest saves 15% of the compile but slows the runs by about as
# much.
# VL_GROUPS: how many C++ files of each kind (evaluation code, the rest) Verilator writes per
# model. Its default, the verilation thread count, would cap the compile of the enterprise-8ch
# top-level testbench at four jobs however many slots make has; with eight of each kind one
# model's compile can take every slot.
VL_VJOBS    ?= 2
VL_GROUPS   ?= 8
VL_OPT_FAST ?= -O1
VL_OPT_SLOW ?= -O1
VL_SIM     := $(VL_COMMON) --cc --exe --main --timing --assert -j $(VL_VJOBS) \
              --output-groups $(VL_GROUPS) -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
              -Wno-UNUSEDPARAM
vl_cxx      = $(MAKE) --no-print-directory -s -C $(1) -f V$(2).mk \
              $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) OPT_FAST="$(VL_OPT_FAST)" \
              OPT_SLOW="$(VL_OPT_SLOW)" OPT_GLOBAL="$(VL_OPT_FAST)"
RUN_FLAGS  := +verilator+rand+reset+2
# Sources of a simulation model: $(call sim_deps,<folders>) lists the RTL, the checkers, the
# reference model and the shared testbench models with those testbench folders.
sim_deps    = $(shell find rtl dv/checkers dv/model dv/common $(1) -name '*.v' -o -name '*.vh' \
                -o -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.h' \
                2>/dev/null)

# Each included file adds its tests to UNIT_TESTS or TOP_TESTS (make target test-<name>), the
# simulation models a test runs to TEST_BIN_<name>, and those models to PREBUILD.
UNIT_TESTS :=
TOP_TESTS  :=
PREBUILD   :=

# Codec-style unit runs: one make target per configuration, test and seed.
# $(1) unit, $(2) configuration, $(3) model, $(4) run flags, $(5) test:seed
define UNIT_RUN_RULE
UNIT_TESTS += $(1)-$(2)-$(subst :,-,$(5))
TEST_BIN_$(1)-$(2)-$(subst :,-,$(5)) := $(3)
.PHONY: test-$(1)-$(2)-$(subst :,-,$(5))
test-$(1)-$(2)-$(subst :,-,$(5)): $(3)
	@bash dv/unit/codec_common/run_tests.sh $(3) $(2) "$(4)" $(5)
endef
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/model/model.mk
-include dv/tests/top.mk
-include dv/coverage/cov.mk
-include dv/formal/formal.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/mutants/mutants.mk
-include dv/gls/gls.mk

.PHONY: all lint test elab list-tests prebuild clean
all: lint test elab formal

list-tests:
	@echo $(UNIT_TESTS) $(TOP_TESTS)

# The unit testbench models (lint/run_lint.py lints each with its build's sources and options).
.PHONY: print-unit-models
print-unit-models:
	@echo $(filter $(BUILD)/unit/%,$(PREBUILD))

# Every simulation model, built in parallel under make -j.
prebuild: $(PREBUILD)

# dv/run_tests.py runs one make for every test (run-<name> below, each depending on its own
# models), the longest tests first, so that builds and runs share the job slots. It prints the
# summary "N passed, N failed".
test:
	@$(PYTHON) dv/run_tests.py --make "$(MAKE)" --build $(BUILD) --jobs $(JOBS) \
	  $(UNIT_TESTS) $(TOP_TESTS)

# run-<name>: test-<name> with its output in $(BUILD)/logs/<name>.log, ending with its exit
# status and time; stopped after TEST_TIMEOUT seconds.
# The limit is wall-clock only (a test's own cycle watchdog is its hang check): the longest
# enterprise-8ch top-level tests (the multi-plane and program-throughput tests) simulate 25 to 30
# minutes on a loaded eight-core machine.
TEST_TIMEOUT ?= 3600
define RUN_RULE
.PHONY: run-$(1)
run-$(1): $(TEST_BIN_$(1))
	@mkdir -p $(BUILD)/logs; t0=$$$$(date +%s%N); \
	timeout -k 10 $(TEST_TIMEOUT) $(MAKE) --no-print-directory test-$(1) \
	  > $(BUILD)/logs/$(1).log 2>&1; rc=$$$$?; \
	echo "RUN EXIT $$$$rc MS $$$$(( ($$$$(date +%s%N) - t0) / 1000000 ))" \
	  >> $(BUILD)/logs/$(1).log; echo "RUN DONE $(1)"
endef
$(foreach t,$(UNIT_TESTS) $(TOP_TESTS),$(eval $(call RUN_RULE,$(t))))

# Every outer BCH unit is part of bnf_top, so the lint and elaboration of bnf_top check them;
# their own per-unit checks (make lint-bch and make elab-bch, dv/unit/bch/unit.mk) and those of
# the read-level tracking units (make lint-rlt and make elab-rlt) are run by hand.
lint: lint-sw
	@$(PYTHON) lint/run_lint.py --build $(BUILD) --jobs $(JOBS) \
	  $(foreach c,$(CONFIGS),--config $(c))

# The register header and the driver compile as C99 without a warning.
CC ?= cc
.PHONY: lint-sw
lint-sw:
	@$(CC) -std=c99 -Wall -Wextra -Wpedantic -Werror -fsyntax-only sw/bnf_drv.c && \
	  echo "lint sw: passed" || { echo "lint sw: FAILED"; exit 1; }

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
