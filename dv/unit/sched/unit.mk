# Die scheduler unit testbench: built once per configuration into $(BUILD)/unit/sched/<cfg>,
# each test run on fixed seeds from random initial state with assertions on.
#   make test-sched              every test, both configurations
#   make test-sched-<cfg>        one configuration (enterprise or boot)
UNIT_TESTS += sched

SCHED_TESTS := sched_ordering:1 sched_chains:1 sched_aging:1 sched_aging:2 sched_aging:3 \
               sched_fairness:1 sched_staging:1 sched_reread:1 sched_offline:1 sched_offline:2 \
               sched_random:1 sched_random:2 sched_random:3 sched_reset:1 \
               sched_pair:1
SCHED_RTL   := -F rtl/common/common.f -F rtl/sched/sched.f
SCHED_CHK   := -F dv/checkers/common_chk.f -F dv/checkers/sched_chk.f

.PHONY: test-sched test-sched-enterprise test-sched-boot
# both configurations, the second one also when the first fails
test-sched:
	@rc=0; for c in enterprise boot; do $(MAKE) --no-print-directory test-sched-$$c || rc=1; done; \
	exit $$rc

test-sched-enterprise test-sched-boot: test-sched-%:
	@mkdir -p $(BUILD)/unit/sched/$*
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/100ps $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_sched_tb -Mdir $(BUILD)/unit/sched/$* \
	  $(SCHED_RTL) $(SCHED_CHK) -F dv/unit/sched/tb.f > $(BUILD)/unit/sched/$*/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/unit/sched/$*/build.log; \
	       echo "TEST FAILED: sched_$*: build failed"; exit 1; }
	@fails=0; for ts in $(SCHED_TESTS); do \
	  test=$${ts%%:*}; seed=$${ts##*:}; log=$(BUILD)/unit/sched/$*/$${test}_$$seed.log; \
	  $(BUILD)/unit/sched/$*/Vbnf_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed \
	    +verilator+error+limit+1000 +test=$$test > $$log 2>&1; rc=$$?; \
	  line=$$(grep -E "^TEST (PASSED|FAILED): " $$log | tail -n 1); \
	  grep -E "^MEASURE " $$log; \
	  if [ $$rc -eq 0 ] && [ "$$line" = "TEST PASSED: $$test" ]; then \
	    echo "$* seed $$seed: $$line"; \
	  else \
	    echo "$* seed $$seed: $${line:-TEST FAILED: $$test: exit status $$rc} ($$log)"; \
	    fails=$$((fails + 1)); \
	  fi; \
	done; exit $$((fails != 0))

# Suspend and resume tests of the scheduler (the Die scheduler page, "Extensions"), a unit test
# of their own (built into $(BUILD)/unit/sched_susp/<cfg>) so that their state is reported
# apart from the tests above:
#   make test-sched_susp         both configurations
#   make test-sched_susp-<cfg>   one configuration
UNIT_TESTS += sched_susp

SCHED_SUSP_TESTS := sched_susp:1 sched_susp:2 sched_susp_cross:1 sched_susp_limit:1

.PHONY: test-sched_susp test-sched_susp-enterprise test-sched_susp-boot
test-sched_susp:
	@rc=0; for c in enterprise boot; do $(MAKE) --no-print-directory test-sched_susp-$$c || rc=1; \
	done; exit $$rc

test-sched_susp-enterprise test-sched_susp-boot: test-sched_susp-%:
	@mkdir -p $(BUILD)/unit/sched_susp/$*
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/100ps $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_sched_tb -Mdir $(BUILD)/unit/sched_susp/$* \
	  $(SCHED_RTL) $(SCHED_CHK) -F dv/unit/sched/tb.f > $(BUILD)/unit/sched_susp/$*/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/unit/sched_susp/$*/build.log; \
	       echo "TEST FAILED: sched_susp_$*: build failed"; exit 1; }
	@fails=0; for ts in $(SCHED_SUSP_TESTS); do \
	  test=$${ts%%:*}; seed=$${ts##*:}; log=$(BUILD)/unit/sched_susp/$*/$${test}_$$seed.log; \
	  $(BUILD)/unit/sched_susp/$*/Vbnf_sched_tb $(RUN_FLAGS) +verilator+seed+$$seed \
	    +verilator+error+limit+1000 +test=$$test > $$log 2>&1; rc=$$?; \
	  line=$$(grep -E "^TEST (PASSED|FAILED): " $$log | tail -n 1); \
	  grep -E "^MEASURE " $$log; \
	  if [ $$rc -eq 0 ] && [ "$$line" = "TEST PASSED: $$test" ]; then \
	    echo "$* seed $$seed: $$line"; \
	  else \
	    echo "$* seed $$seed: $${line:-TEST FAILED: $$test: exit status $$rc} ($$log)"; \
	    fails=$$((fails + 1)); \
	  fi; \
	done; exit $$((fails != 0))
