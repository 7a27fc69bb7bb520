# Smoke test of the encoder and the bit-flip decoder (not the sign-off testbenches in
# dv/unit/enc and dv/unit/bf): one build and run per configuration against the small model in
# the testbench, checkers bound. The error limit is raised so that a checker failure still
# ends in the test's own TEST FAILED line.
UNIT_TESTS += encbf_smoke

ENCBF_SMOKE_DIR   = $(BUILD)/unit/encbf_smoke
ENCBF_SMOKE_CFGS  = enterprise:1: boot:2:-DBNF_CFG_BOOT
ENCBF_SMOKE_FILES = -F rtl/common/common.f -F rtl/ldpc/ldpc.f -F dv/checkers/common_chk.f \
  dv/checkers/bnf_ldpc_ctab_chk.sv dv/checkers/bnf_ldpc_enc_chk.sv \
  dv/checkers/bnf_ldpc_bf_chk.sv dv/checkers/bnf_ldpc_bf_pass_chk.sv \
  dv/checkers/bnf_ldpc_bf_store_chk.sv -F dv/unit/encbf_smoke/tb.f

.PHONY: test-encbf_smoke
test-encbf_smoke:
	@set -e; for c in $(ENCBF_SMOKE_CFGS); do \
	  IFS=: read -r cfg seed def <<< "$$c"; \
	  mkdir -p $(ENCBF_SMOKE_DIR)/$$cfg; \
	  $(VERILATOR) $(VL_SIM) $$def --top-module encbf_smoke_tb -Mdir $(ENCBF_SMOKE_DIR)/$$cfg \
	    $(ENCBF_SMOKE_FILES) > $(ENCBF_SMOKE_DIR)/$$cfg/build.log 2>&1 || { \
	    cat $(ENCBF_SMOKE_DIR)/$$cfg/build.log; \
	    echo "TEST FAILED: encbf_smoke_$$cfg: build failed"; exit 1; }; \
	  $(ENCBF_SMOKE_DIR)/$$cfg/Vencbf_smoke_tb $(RUN_FLAGS) +verilator+error+limit+1000 \
	    +verilator+seed+$$seed; \
	done
