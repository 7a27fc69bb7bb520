# Slot-credit pool unit tests: aging of allocation requests (a large request among small ones
# that keep fitting), the hold against re-reads of waiting recovery contexts and the read minimum
# against staged programs (+test=deadlock), with the pool's bound checker (boot-2ch sized pool,
# one build, each test on two seeds).
#   make test-buf_pool              every test and seed
BUF_POOL_DIR   = $(BUILD)/unit/buf_pool
BUF_POOL_RUNS  := aging:1 aging:2 deadlock:1 deadlock:2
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

BUF_POOL_NAMES := $(subst :,-,$(BUF_POOL_RUNS))
UNIT_TESTS += $(addprefix buf_pool-,$(BUF_POOL_NAMES))
$(foreach r,$(BUF_POOL_NAMES),$(eval TEST_BIN_buf_pool-$(r) := $(BUF_POOL_DIR)/Vbnf_pool_tb))
.PHONY: test-buf_pool $(addprefix test-buf_pool-,$(BUF_POOL_NAMES))
test-buf_pool: $(addprefix test-buf_pool-,$(BUF_POOL_NAMES))
$(addprefix test-buf_pool-,$(BUF_POOL_NAMES)): test-buf_pool-%: $(BUF_POOL_DIR)/Vbnf_pool_tb
	@t=$(word 1,$(subst -, ,$*)); s=$(word 2,$(subst -, ,$*)); \
	  $(BUF_POOL_DIR)/Vbnf_pool_tb $(RUN_FLAGS) +verilator+seed+$$s +test=$$t \
	  +verilator+error+limit+100 > $(BUF_POOL_DIR)/run_$*.log 2>&1; rc=$$?; \
	  grep -E '^(TEST|MEASURE)' $(BUF_POOL_DIR)/run_$*.log || \
	    { echo "TEST FAILED: buf_pool $*: no result line"; exit 1; }; exit $$rc
