# Min-sum decoder smoke test: directed codewords against the reference model at both
# configurations, and the edge-update rate with two codewords in flight (MEASURE lines).
#   make test-ms_smoke              both configurations
MS_SMOKE_DIR   = $(BUILD)/unit/ms_smoke
MS_SMOKE_RTL   = -F rtl/common/common.f -F rtl/ldpc/ldpc.f
MS_SMOKE_CHK   = -F dv/checkers/common_chk.f $(wildcard dv/checkers/bnf_ldpc_ms*_chk.sv)
MS_SMOKE_MODEL = dv/model/bnf_model_pkg.sv dv/model/bnf_codec_model.cpp dv/model/bnf_model_dpi.cpp
PREBUILD += $(MS_SMOKE_DIR)/enterprise/Vbnf_ldpc_ms_smoke_tb \
  $(MS_SMOKE_DIR)/boot/Vbnf_ldpc_ms_smoke_tb

$(MS_SMOKE_DIR)/%/Vbnf_ldpc_ms_smoke_tb: $(call sim_deps,dv/unit/ms_smoke)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_ldpc_ms_smoke_tb -Mdir $(@D) \
	  $(MS_SMOKE_RTL) $(MS_SMOKE_CHK) $(MS_SMOKE_MODEL) -F dv/unit/ms_smoke/tb.f \
	  > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_ldpc_ms_smoke_tb) >> $(@D)/build.log 2>&1 || { \
	  cat $(@D)/build.log; echo "TEST FAILED: ms_smoke_$*: build failed"; exit 1; }

UNIT_TESTS += ms_smoke-enterprise ms_smoke-boot
TEST_BIN_ms_smoke-enterprise := $(MS_SMOKE_DIR)/enterprise/Vbnf_ldpc_ms_smoke_tb
TEST_BIN_ms_smoke-boot       := $(MS_SMOKE_DIR)/boot/Vbnf_ldpc_ms_smoke_tb
.PHONY: test-ms_smoke test-ms_smoke-enterprise test-ms_smoke-boot
test-ms_smoke: test-ms_smoke-enterprise test-ms_smoke-boot
test-ms_smoke-enterprise test-ms_smoke-boot: test-ms_smoke-%: \
  $(MS_SMOKE_DIR)/%/Vbnf_ldpc_ms_smoke_tb
	@fail=0; $(MS_SMOKE_DIR)/$*/Vbnf_ldpc_ms_smoke_tb $(RUN_FLAGS) +verilator+seed+1 \
	  +verilator+error+limit+1000 +tmpdir=$(MS_SMOKE_DIR)/$* \
	  > $(MS_SMOKE_DIR)/$*/run.log 2>&1 || fail=1; \
	grep -E '^(TEST|MEASURE)' $(MS_SMOKE_DIR)/$*/run.log || \
	  { echo "TEST FAILED: ms_smoke_$*: no result line"; fail=1; }; \
	exit $$fail
