# Encoder unit testbench: built once per configuration, each test run on fixed seeds.
include dv/unit/codec_common/codec_common.mk
#   make test-enc                 every test, both configurations
#   make test-enc-<cfg>           one configuration (enterprise or boot)
UNIT_TESTS += enc

ENC_TESTS := enc_random:1 enc_random:2 enc_patterns:1 enc_cycles:1 enc_reset:1 \
             enc_unloaded:1 enc_ctab_busy:1 enc_stress:1
ENC_CHK   := $(CODEC_TB_CHK) $(wildcard dv/checkers/bnf_ldpc_ctab*_chk.sv \
                                        dv/checkers/bnf_ldpc_enc*_chk.sv)
ENC_RTL   ?= -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F rtl/regs/regs.f

.PHONY: test-enc test-enc-enterprise test-enc-boot
# both configurations, the second one also when the first fails
test-enc:
	@rc=0; for c in enterprise boot; do $(MAKE) --no-print-directory test-enc-$$c || rc=1; done; \
	exit $$rc

test-enc-enterprise test-enc-boot: test-enc-%:
	@mkdir -p $(BUILD)/unit/enc/$*
	$(VERILATOR) $(VL_SIM) $(CODEC_TB_VL) $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_ldpc_enc_tb -Mdir $(BUILD)/unit/enc/$* \
	  $(ENC_RTL) $(ENC_CHK) $(CODEC_TB_MODEL) -F dv/unit/enc/tb.f
	@$(CODEC_TB_RUN) $(BUILD)/unit/enc/$*/Vbnf_ldpc_enc_tb $* "$(RUN_FLAGS)" $(ENC_TESTS)
