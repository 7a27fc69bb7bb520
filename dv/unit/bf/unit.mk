# Bit-flip decoder unit testbench: built once per configuration, each test run on fixed seeds.
include dv/unit/codec_common/codec_common.mk
#   make test-bf                  every test, both configurations
#   make test-bf-<cfg>            one configuration (enterprise or boot)
UNIT_TESTS += bf

BF_TESTS := bf_clean:1 bf_sparse:1 bf_sparse:2 bf_heavy:1 bf_iter_limit:1 bf_two_in_flight:1 \
            bf_reset:1 bf_thresholds:1 bf_unloaded:1 bf_ctab_busy:1 bf_stress:1 \
            bf_flips_saturate:1 bf_abort:1 bf_abort:2
BF_CHK   := $(CODEC_TB_CHK) $(wildcard dv/checkers/bnf_ldpc_ctab*_chk.sv \
                                       dv/checkers/bnf_ldpc_bf*_chk.sv)
BF_RTL   ?= -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F rtl/regs/regs.f

.PHONY: test-bf test-bf-enterprise test-bf-boot
# both configurations, the second one also when the first fails
test-bf:
	@rc=0; for c in enterprise boot; do $(MAKE) --no-print-directory test-bf-$$c || rc=1; done; \
	exit $$rc

test-bf-enterprise test-bf-boot: test-bf-%:
	@mkdir -p $(BUILD)/unit/bf/$*
	$(VERILATOR) $(VL_SIM) $(CODEC_TB_VL) $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_ldpc_bf_tb -Mdir $(BUILD)/unit/bf/$* \
	  $(BF_RTL) $(BF_CHK) $(CODEC_TB_MODEL) -F dv/unit/bf/tb.f
	@$(CODEC_TB_RUN) $(BUILD)/unit/bf/$*/Vbnf_ldpc_bf_tb $* "$(RUN_FLAGS)" $(BF_TESTS)
