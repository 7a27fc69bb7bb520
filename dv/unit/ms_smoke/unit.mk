# Min-sum decoder smoke test: directed codewords against the reference model at both
# configurations, and the edge-update rate with two codewords in flight (MEASURE lines).
UNIT_TESTS += ms_smoke

MS_SMOKE_DIR   = $(BUILD)/unit/ms_smoke
MS_SMOKE_RTL   = -F rtl/common/common.f -F rtl/ldpc/ldpc.f
MS_SMOKE_CHK   = -F dv/checkers/common_chk.f $(wildcard dv/checkers/bnf_ldpc_ms*_chk.sv)
MS_SMOKE_MODEL = dv/model/bnf_model_pkg.sv dv/model/bnf_codec_model.cpp dv/model/bnf_model_dpi.cpp

.PHONY: test-ms_smoke
test-ms_smoke:
	@fail=0; for cfg in enterprise boot; do \
	  mkdir -p $(MS_SMOKE_DIR)/$$cfg; \
	  $(VERILATOR) $(VL_SIM) --timescale 1ns/1ps $$([ $$cfg = boot ] && echo -DBNF_CFG_BOOT) \
	    --top-module bnf_ldpc_ms_smoke_tb -Mdir $(MS_SMOKE_DIR)/$$cfg \
	    $(MS_SMOKE_RTL) $(MS_SMOKE_CHK) $(MS_SMOKE_MODEL) -F dv/unit/ms_smoke/tb.f \
	    > $(MS_SMOKE_DIR)/$$cfg/build.log 2>&1 || { cat $(MS_SMOKE_DIR)/$$cfg/build.log; \
	    echo "TEST FAILED: ms_smoke_$$cfg: build failed"; fail=1; continue; }; \
	  $(MS_SMOKE_DIR)/$$cfg/Vbnf_ldpc_ms_smoke_tb $(RUN_FLAGS) +verilator+seed+1 \
	    +verilator+error+limit+1000 +tmpdir=$(MS_SMOKE_DIR)/$$cfg \
	    > $(MS_SMOKE_DIR)/$$cfg/run.log 2>&1 || fail=1; \
	  grep -E '^(TEST|MEASURE)' $(MS_SMOKE_DIR)/$$cfg/run.log || \
	    { echo "TEST FAILED: ms_smoke_$$cfg: no result line"; fail=1; }; \
	done; exit $$fail
