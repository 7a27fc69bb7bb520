# Min-sum decoder unit testbench: built once per configuration, each test run on fixed seeds,
# each run its own make target.
include dv/unit/codec_common/codec_common.mk
#   make test-ms                          every test, both configurations
#   make test-ms-<cfg>                    one configuration (enterprise or boot)
#   make test-ms-<cfg>-<test>-<seed>      one run
# ms_edge_rate measures the enterprise rate-0.903 code and runs at enterprise only.

MS_TESTS_BOTH := ms_hard:1 ms_soft:1 ms_shared_column_early_term:1 \
                 ms_first_iter_and_limit:1 ms_back_to_back:1 ms_reset:1 \
                 ms_settings:1 ms_ctab_busy:1 ms_stress:1 ms_reject:1 \
                 ms_abort:1 ms_abort:2 ms_unloaded:1 ms_sc_unloaded:1 \
                 ms_sc_window:1
MS_TESTS_enterprise := $(MS_TESTS_BOTH) ms_edge_rate:1
MS_TESTS_boot := $(MS_TESTS_BOTH)
# The soft-read combiner sits in front of the decoder (ms_sc_unloaded, ms_sc_window), with its
# checker.
MS_CHK   := $(CODEC_TB_CHK) $(wildcard dv/checkers/bnf_ldpc_ms*_chk.sv) \
            dv/checkers/bnf_ldpc_soft_chk.sv
MS_RTL   ?= -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F rtl/ldpc/soft.f -F rtl/regs/regs.f

MS_BIN    = $(BUILD)/unit/ms/$(1)/Vbnf_ldpc_ms_tb
PREBUILD += $(call MS_BIN,enterprise) $(call MS_BIN,boot)

$(BUILD)/unit/ms/%/Vbnf_ldpc_ms_tb: $(call sim_deps,dv/unit/codec_common dv/unit/ms)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) $(CODEC_TB_VL) $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_ldpc_ms_tb -Mdir $(@D) $(MS_RTL) $(MS_CHK) $(CODEC_TB_MODEL) \
	  -F dv/unit/ms/tb.f > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_ldpc_ms_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: ms-$*: build failed"; exit 1; }

$(foreach c,enterprise boot,$(foreach t,$(MS_TESTS_$(c)),\
  $(eval $(call UNIT_RUN_RULE,ms,$(c),$(call MS_BIN,$(c)),$(RUN_FLAGS),$(t)))))

.PHONY: test-ms test-ms-enterprise test-ms-boot
test-ms: test-ms-enterprise test-ms-boot
test-ms-enterprise: $(foreach t,$(MS_TESTS_enterprise),test-ms-enterprise-$(subst :,-,$(t)))
test-ms-boot: $(foreach t,$(MS_TESTS_boot),test-ms-boot-$(subst :,-,$(t)))
