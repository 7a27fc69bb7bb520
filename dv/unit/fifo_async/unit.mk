# Asynchronous FIFO unit test: two DEPTH/WIDTH builds, each run at 500/200 MHz, 200/500 MHz and
# two non-integer ratios with jitter (half periods and jitter in picoseconds).
#   make test-fifo_async            both builds
FIFO_ASYNC_DIR  = $(BUILD)/unit/fifo_async
FIFO_ASYNC_CFGS = w8_d4:8:4 w40_d32:40:32
FIFO_ASYNC_RUNS = 500_200:1000:2500:20 200_500:2500:1000:20 500_321:1000:1556:300 \
                  321_500:1556:1000:300
# first seed of each build's runs
FIFO_ASYNC_SEED_w8_d4   := 1
FIFO_ASYNC_SEED_w40_d32 := 5
fifo_async_width = $(word 2,$(subst :, ,$(filter $(1):%,$(FIFO_ASYNC_CFGS))))
fifo_async_depth = $(word 3,$(subst :, ,$(filter $(1):%,$(FIFO_ASYNC_CFGS))))
FIFO_ASYNC_TAGS := $(foreach c,$(FIFO_ASYNC_CFGS),$(word 1,$(subst :, ,$(c))))
PREBUILD += $(foreach t,$(FIFO_ASYNC_TAGS),$(FIFO_ASYNC_DIR)/$(t)/Vbnf_fifo_async_tb)

$(FIFO_ASYNC_DIR)/%/Vbnf_fifo_async_tb: $(call sim_deps,dv/unit/fifo_async)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ps/1ps --top-module bnf_fifo_async_tb \
	  -GWIDTH=$(call fifo_async_width,$*) -GDEPTH=$(call fifo_async_depth,$*) -Mdir $(@D) \
	  -F rtl/common/common.f -F dv/checkers/common_chk.f -F dv/unit/fifo_async/tb.f \
	  > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_fifo_async_tb) >> $(@D)/build.log 2>&1 || { \
	  cat $(@D)/build.log; echo "TEST FAILED: fifo_async_$*: build failed"; exit 1; }

UNIT_TESTS += $(addprefix fifo_async-,$(FIFO_ASYNC_TAGS))
$(foreach t,$(FIFO_ASYNC_TAGS),\
  $(eval TEST_BIN_fifo_async-$(t) := $(FIFO_ASYNC_DIR)/$(t)/Vbnf_fifo_async_tb))
.PHONY: test-fifo_async $(addprefix test-fifo_async-,$(FIFO_ASYNC_TAGS))
test-fifo_async: $(addprefix test-fifo_async-,$(FIFO_ASYNC_TAGS))
$(addprefix test-fifo_async-,$(FIFO_ASYNC_TAGS)): test-fifo_async-%: \
  $(FIFO_ASYNC_DIR)/%/Vbnf_fifo_async_tb
	@fail=0; seed=$(FIFO_ASYNC_SEED_$*); tag=$*; \
	for run in $(FIFO_ASYNC_RUNS); do \
	  IFS=: read -r rname wr_half rd_half jitter <<< "$$run"; \
	  $(FIFO_ASYNC_DIR)/$$tag/Vbnf_fifo_async_tb $(RUN_FLAGS) +verilator+seed+$$seed \
	    +verilator+error+limit+1000 +name=fifo_async_$${tag}_$$rname \
	    +wr_half_ps=$$wr_half +rd_half_ps=$$rd_half +jitter_ps=$$jitter \
	    > $(FIFO_ASYNC_DIR)/$$tag/$$rname.log 2>&1 || fail=1; \
	  grep -E '^(TEST|MEASURE|fifo_async)' $(FIFO_ASYNC_DIR)/$$tag/$$rname.log || \
	    { echo "TEST FAILED: fifo_async_$${tag}_$$rname: no result line"; fail=1; }; \
	  seed=$$((seed + 1)); \
	done; exit $$fail
