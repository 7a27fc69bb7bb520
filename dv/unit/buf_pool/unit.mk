# Slot-credit pool unit tests: aging of allocation requests (a large request among small ones
# that keep fitting) and the hold against re-reads of waiting recovery contexts (+test=deadlock),
# with the pool's bound checker (boot-2ch sized pool, one build).
UNIT_TESTS += buf_pool

BUF_POOL_DIR = $(BUILD)/unit/buf_pool

.PHONY: test-buf_pool
test-buf_pool:
	@mkdir -p $(BUF_POOL_DIR)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module bnf_pool_tb -Mdir $(BUF_POOL_DIR) \
	  -F rtl/common/common.f rtl/buf/bnf_buf_barrier.v rtl/buf/bnf_buf_pool.v \
	  -F dv/checkers/common_chk.f dv/checkers/bnf_buf_barrier_chk.sv \
	  dv/checkers/bnf_buf_pool_chk.sv -F dv/unit/buf_pool/tb.f \
	  > $(BUF_POOL_DIR)/build.log 2>&1 || { cat $(BUF_POOL_DIR)/build.log; \
	  echo "TEST FAILED: buf_pool: build failed"; exit 1; }
	@fail=0; for t in aging deadlock; do for seed in 1 2; do \
	  $(BUF_POOL_DIR)/Vbnf_pool_tb $(RUN_FLAGS) +verilator+seed+$$seed +test=$$t \
	    +verilator+error+limit+100 > $(BUF_POOL_DIR)/run_$${t}_$$seed.log 2>&1 || fail=1; \
	  grep -E '^(TEST|MEASURE)' $(BUF_POOL_DIR)/run_$${t}_$$seed.log || \
	    { echo "TEST FAILED: buf_pool $$t seed $$seed: no result line"; fail=1; }; \
	done; done; exit $$fail
