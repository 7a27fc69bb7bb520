# Smoke test of the encoder and the bit-flip decoder (not the sign-off testbenches in
# dv/unit/enc and dv/unit/bf): one build and run per configuration against the small model in
# the testbench, checkers bound. The error limit is raised so that a checker failure still
# ends in the test's own TEST FAILED line.
#   make test-encbf_smoke           both configurations
ENCBF_SMOKE_DIR   = $(BUILD)/unit/encbf_smoke
ENCBF_SMOKE_FILES = -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F dv/checkers/common_chk.f \
  dv/checkers/bnf_ldpc_ctab_chk.sv dv/checkers/bnf_ldpc_enc_chk.sv \
  dv/checkers/bnf_ldpc_bf_chk.sv dv/checkers/bnf_ldpc_bf_pass_chk.sv \
  dv/checkers/bnf_ldpc_bf_store_chk.sv -F dv/unit/encbf_smoke/tb.f
ENCBF_SMOKE_SEED_enterprise := 1
ENCBF_SMOKE_SEED_boot       := 2
PREBUILD += $(ENCBF_SMOKE_DIR)/enterprise/Vencbf_smoke_tb $(ENCBF_SMOKE_DIR)/boot/Vencbf_smoke_tb

$(ENCBF_SMOKE_DIR)/%/Vencbf_smoke_tb: $(call sim_deps,dv/unit/encbf_smoke)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module encbf_smoke_tb \
	  -Mdir $(@D) $(ENCBF_SMOKE_FILES) > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),encbf_smoke_tb) >> $(@D)/build.log 2>&1 || { \
	  cat $(@D)/build.log; echo "TEST FAILED: encbf_smoke_$*: build failed"; exit 1; }

UNIT_TESTS += encbf_smoke-enterprise encbf_smoke-boot
TEST_BIN_encbf_smoke-enterprise := $(ENCBF_SMOKE_DIR)/enterprise/Vencbf_smoke_tb
TEST_BIN_encbf_smoke-boot       := $(ENCBF_SMOKE_DIR)/boot/Vencbf_smoke_tb
.PHONY: test-encbf_smoke test-encbf_smoke-enterprise test-encbf_smoke-boot
test-encbf_smoke: test-encbf_smoke-enterprise test-encbf_smoke-boot
test-encbf_smoke-enterprise test-encbf_smoke-boot: test-encbf_smoke-%: \
  $(ENCBF_SMOKE_DIR)/%/Vencbf_smoke_tb
	$(ENCBF_SMOKE_DIR)/$*/Vencbf_smoke_tb $(RUN_FLAGS) +verilator+error+limit+1000 \
	  +verilator+seed+$(ENCBF_SMOKE_SEED_$*)
