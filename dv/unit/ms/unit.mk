# Min-sum decoder unit testbench: built once per configuration, each test run on fixed seeds.
include dv/unit/codec_common/codec_common.mk
#   make test-ms                  every test, both configurations
#   make test-ms-<cfg>            one configuration (enterprise or boot)
# ms_edge_rate measures the enterprise rate-0.903 code and runs at enterprise only.
UNIT_TESTS += ms

MS_TESTS_BOTH := ms_hard:1 ms_soft:1 ms_shared_column_early_term:1 \
                 ms_first_iter_and_limit:1 ms_back_to_back:1 ms_reset:1 \
                 ms_settings:1 ms_ctab_busy:1 ms_stress:1 ms_reject:1 \
                 ms_abort:1 ms_abort:2 ms_unloaded:1
MS_TESTS_enterprise := $(MS_TESTS_BOTH) ms_edge_rate:1
MS_TESTS_boot := $(MS_TESTS_BOTH)
MS_CHK   := $(CODEC_TB_CHK) $(wildcard dv/checkers/bnf_ldpc_ms*_chk.sv)
MS_RTL   ?= -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F rtl/regs/regs.f

.PHONY: test-ms test-ms-enterprise test-ms-boot
# both configurations, the second one also when the first fails
test-ms:
	@rc=0; for c in enterprise boot; do $(MAKE) --no-print-directory test-ms-$$c || rc=1; done; \
	exit $$rc

test-ms-enterprise test-ms-boot: test-ms-%:
	@mkdir -p $(BUILD)/unit/ms/$*
	$(VERILATOR) $(VL_SIM) $(CODEC_TB_VL) $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_ldpc_ms_tb -Mdir $(BUILD)/unit/ms/$* \
	  $(MS_RTL) $(MS_CHK) $(CODEC_TB_MODEL) -F dv/unit/ms/tb.f
	@$(CODEC_TB_RUN) $(BUILD)/unit/ms/$*/Vbnf_ldpc_ms_tb $* "$(RUN_FLAGS)" $(MS_TESTS_$*)
