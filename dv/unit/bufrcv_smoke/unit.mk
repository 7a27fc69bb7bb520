# Smoke test of the buffer manager, DMA, soft-read combiner and recovery controller,
# built once per configuration (enterprise-8ch and boot-2ch). The checker error limit is raised
# so that the test prints its own TEST FAILED line naming the first checker failure.
BUFRCV_SMOKE_SRC := -F rtl/common/common.f -F rtl/buf/buf.f -F rtl/ldpc/soft.f -F rtl/rcv/rcv.f \
  -F dv/checkers/common_chk.f -F dv/checkers/bufrcv_chk.f -F dv/unit/bufrcv_smoke/tb.f

UNIT_TESTS += bufrcv_smoke bufrcv_smoke_boot
.PHONY: test-bufrcv_smoke test-bufrcv_smoke_boot
test-bufrcv_smoke:
	@mkdir -p $(BUILD)/unit/bufrcv_smoke
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module bnf_bufrcv_smoke_tb \
	  -Mdir $(BUILD)/unit/bufrcv_smoke $(BUFRCV_SMOKE_SRC)
	$(BUILD)/unit/bufrcv_smoke/Vbnf_bufrcv_smoke_tb $(RUN_FLAGS) +verilator+seed+1 \
	  +verilator+error+limit+100

test-bufrcv_smoke_boot:
	@mkdir -p $(BUILD)/unit/bufrcv_smoke_boot
	$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps +define+BNF_SMOKE_BOOT \
	  --top-module bnf_bufrcv_smoke_tb -Mdir $(BUILD)/unit/bufrcv_smoke_boot $(BUFRCV_SMOKE_SRC)
	$(BUILD)/unit/bufrcv_smoke_boot/Vbnf_bufrcv_smoke_tb $(RUN_FLAGS) +verilator+seed+1 \
	  +verilator+error+limit+100
