# Die scheduler unit testbench: built once per configuration into $(BUILD)/unit/sched/<cfg>,
# each test run on fixed seeds from random initial state with assertions on, each run its own
# make target.
#   make test-sched                       every test, both configurations
#   make test-sched-<cfg>                 one configuration (enterprise or boot)
#   make test-sched-<cfg>-<test>-<seed>   one run

SCHED_TESTS := sched_ordering:1 sched_chains:1 sched_aging:1 sched_aging:2 sched_aging:3 \
               sched_fairness:1 sched_staging:1 sched_reread:1 sched_offline:1 sched_offline:2 \
               sched_random:1 sched_random:2 sched_random:3 sched_random:31 sched_random:83 \
               sched_reset:1 sched_pair:1 sched_cache:1 sched_pair_abort:1 sched_pair_done:1 \
               sched_reread_order:1 sched_reread_order:2 sched_requeue:1 sched_requeue:2 \
               sched_dep:1 sched_dep:2 sched_dep:35 sched_dep:37 sched_dep:60 sched_dep:77 \
               sched_susp_left:1 sched_susp_left:2
SCHED_RTL   := -F rtl/common/common.f -F rtl/sched/sched.f
SCHED_CHK   := -F dv/checkers/common_chk.f -F dv/checkers/sched_chk.f

SCHED_BIN    = $(BUILD)/unit/sched/$(1)/Vbnf_sched_tb
PREBUILD    += $(call SCHED_BIN,enterprise) $(call SCHED_BIN,boot)

$(BUILD)/unit/sched/%/Vbnf_sched_tb: $(call sim_deps,dv/unit/sched)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/100ps $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_sched_tb -Mdir $(@D) $(SCHED_RTL) $(SCHED_CHK) -F dv/unit/sched/tb.f \
	  > $(@D)/build.log 2>&1 && $(call vl_cxx,$(@D),bnf_sched_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: sched_$*: build failed"; exit 1; }

$(foreach c,enterprise boot,$(foreach t,$(SCHED_TESTS),\
  $(eval $(call UNIT_RUN_RULE,sched,$(c),$(call SCHED_BIN,$(c)),\
    $(RUN_FLAGS) +verilator+error+limit+1000,$(t)))))

.PHONY: test-sched test-sched-enterprise test-sched-boot
test-sched: test-sched-enterprise test-sched-boot
test-sched-enterprise: $(foreach t,$(SCHED_TESTS),test-sched-enterprise-$(subst :,-,$(t)))
test-sched-boot: $(foreach t,$(SCHED_TESTS),test-sched-boot-$(subst :,-,$(t)))

# Suspend and resume tests of the scheduler (the Die scheduler page, "Suspend and resume"), run
# from the same model under their own names so that their state is reported apart:
#   make test-sched_susp         both configurations
SCHED_SUSP_TESTS := sched_susp:1 sched_susp:2 sched_susp_cross:1 sched_susp_limit:1 \
                    sched_rdfirst:1
$(foreach c,enterprise boot,$(foreach t,$(SCHED_SUSP_TESTS),\
  $(eval $(call UNIT_RUN_RULE,sched_susp,$(c),$(call SCHED_BIN,$(c)),\
    $(RUN_FLAGS) +verilator+error+limit+1000,$(t)))))

.PHONY: test-sched_susp
test-sched_susp: $(foreach c,enterprise boot,\
  $(foreach t,$(SCHED_SUSP_TESTS),test-sched_susp-$(c)-$(subst :,-,$(t))))
