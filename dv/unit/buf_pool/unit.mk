# Slot-credit pool unit test: aging of allocation requests (a large request among small ones
# that keep fitting), with the pool's bound checker (boot-2ch sized pool, one build, two seeds).
#   make test-buf_pool              both seeds
BUF_POOL_DIR   = $(BUILD)/unit/buf_pool
BUF_POOL_SEEDS := 1 2
PREBUILD += $(BUF_POOL_DIR)/Vbnf_pool_tb

$(BUF_POOL_DIR)/Vbnf_pool_tb: $(call sim_deps,dv/unit/buf_pool)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module bnf_pool_tb -Mdir $(@D) \
	  -F rtl/common/common.f rtl/buf/bnf_buf_barrier.v rtl/buf/bnf_buf_pool.v \
	  -F dv/checkers/common_chk.f dv/checkers/bnf_buf_barrier_chk.sv \
	  dv/checkers/bnf_buf_pool_chk.sv -F dv/unit/buf_pool/tb.f \
	  > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_pool_tb) >> $(@D)/build.log 2>&1 || { \
	  cat $(@D)/build.log; echo "TEST FAILED: buf_pool: build failed"; exit 1; }

UNIT_TESTS += $(addprefix buf_pool-,$(BUF_POOL_SEEDS))
$(foreach s,$(BUF_POOL_SEEDS),$(eval TEST_BIN_buf_pool-$(s) := $(BUF_POOL_DIR)/Vbnf_pool_tb))
.PHONY: test-buf_pool $(addprefix test-buf_pool-,$(BUF_POOL_SEEDS))
test-buf_pool: $(addprefix test-buf_pool-,$(BUF_POOL_SEEDS))
$(addprefix test-buf_pool-,$(BUF_POOL_SEEDS)): test-buf_pool-%: $(BUF_POOL_DIR)/Vbnf_pool_tb
	@$(BUF_POOL_DIR)/Vbnf_pool_tb $(RUN_FLAGS) +verilator+seed+$* +verilator+error+limit+100 \
	  > $(BUF_POOL_DIR)/run_$*.log 2>&1; rc=$$?; \
	  grep -E '^(TEST|MEASURE)' $(BUF_POOL_DIR)/run_$*.log || \
	    { echo "TEST FAILED: buf_pool seed $*: no result line"; exit 1; }; exit $$rc
