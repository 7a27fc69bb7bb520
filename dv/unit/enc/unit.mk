# Encoder unit testbench: built once per configuration, each test run on fixed seeds, each run
# its own make target.
include dv/unit/codec_common/codec_common.mk
#   make test-enc                         every test, both configurations
#   make test-enc-<cfg>                   one configuration (enterprise or boot)
#   make test-enc-<cfg>-<test>-<seed>     one run

ENC_TESTS := enc_random:1 enc_random:2 enc_patterns:1 enc_cycles:1 enc_reset:1 \
             enc_unloaded:1 enc_ctab_busy:1 enc_stress:1
ENC_CHK   := $(CODEC_TB_CHK) $(wildcard dv/checkers/bnf_ldpc_ctab*_chk.sv \
                                        dv/checkers/bnf_ldpc_enc*_chk.sv)
ENC_RTL   ?= -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F rtl/regs/regs.f

ENC_BIN    = $(BUILD)/unit/enc/$(1)/Vbnf_ldpc_enc_tb
PREBUILD  += $(call ENC_BIN,enterprise) $(call ENC_BIN,boot)

$(BUILD)/unit/enc/%/Vbnf_ldpc_enc_tb: $(call sim_deps,dv/unit/codec_common dv/unit/enc)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) $(CODEC_TB_VL) $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_ldpc_enc_tb -Mdir $(@D) $(ENC_RTL) $(ENC_CHK) $(CODEC_TB_MODEL) \
	  -F dv/unit/enc/tb.f > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_ldpc_enc_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: enc-$*: build failed"; exit 1; }

$(foreach c,enterprise boot,$(foreach t,$(ENC_TESTS),\
  $(eval $(call UNIT_RUN_RULE,enc,$(c),$(call ENC_BIN,$(c)),$(RUN_FLAGS),$(t)))))

.PHONY: test-enc test-enc-enterprise test-enc-boot
test-enc: test-enc-enterprise test-enc-boot
test-enc-enterprise: $(foreach t,$(ENC_TESTS),test-enc-enterprise-$(subst :,-,$(t)))
test-enc-boot: $(foreach t,$(ENC_TESTS),test-enc-boot-$(subst :,-,$(t)))
