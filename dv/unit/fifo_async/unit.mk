# Asynchronous FIFO unit test: two DEPTH/WIDTH builds, each run at 500/200 MHz, 200/500 MHz and
# two non-integer ratios with jitter (half periods and jitter in picoseconds).
UNIT_TESTS += fifo_async

FIFO_ASYNC_DIR  = $(BUILD)/unit/fifo_async
FIFO_ASYNC_CFGS = w8_d4:8:4 w40_d32:40:32
FIFO_ASYNC_RUNS = 500_200:1000:2500:20 200_500:2500:1000:20 500_321:1000:1556:300 \
                  321_500:1556:1000:300

.PHONY: test-fifo_async
test-fifo_async:
	@set -e; for cfg in $(FIFO_ASYNC_CFGS); do \
	  IFS=: read -r tag width depth <<< "$$cfg"; \
	  mkdir -p $(FIFO_ASYNC_DIR)/$$tag; \
	  $(VERILATOR) $(VL_SIM) --timescale 1ps/1ps --top-module bnf_fifo_async_tb \
	    -GWIDTH=$$width -GDEPTH=$$depth -Mdir $(FIFO_ASYNC_DIR)/$$tag \
	    -F rtl/common/common.f -F dv/checkers/common_chk.f -F dv/unit/fifo_async/tb.f \
	    > $(FIFO_ASYNC_DIR)/$$tag/build.log 2>&1 || { cat $(FIFO_ASYNC_DIR)/$$tag/build.log; \
	    echo "TEST FAILED: fifo_async_$$tag: build failed"; exit 1; }; \
	done
	@fail=0; seed=1; for cfg in $(FIFO_ASYNC_CFGS); do \
	  IFS=: read -r tag width depth <<< "$$cfg"; \
	  for run in $(FIFO_ASYNC_RUNS); do \
	    IFS=: read -r rname wr_half rd_half jitter <<< "$$run"; \
	    $(FIFO_ASYNC_DIR)/$$tag/Vbnf_fifo_async_tb $(RUN_FLAGS) +verilator+seed+$$seed \
	      +verilator+error+limit+1000 +name=fifo_async_$${tag}_$$rname \
	      +wr_half_ps=$$wr_half +rd_half_ps=$$rd_half +jitter_ps=$$jitter \
	      > $(FIFO_ASYNC_DIR)/$$tag/$$rname.log 2>&1 || fail=1; \
	    grep -E '^(TEST|MEASURE|fifo_async)' $(FIFO_ASYNC_DIR)/$$tag/$$rname.log || \
	      { echo "TEST FAILED: fifo_async_$${tag}_$$rname: no result line"; fail=1; }; \
	    seed=$$((seed + 1)); \
	  done; \
	done; exit $$fail
