# Smoke test of the host side: register file, AXI master, queue manager, in both
# configurations (enterprise-8ch, and boot-2ch with a 64-bit AXI).
HOST_SMOKE_SRC := --timescale 1ns/1ps -Idv/unit/host_smoke -F rtl/common/common.f \
  -F rtl/axi/axi.f -F rtl/regs/regs.f -F rtl/qm/qm.f -F dv/checkers/common_chk.f \
  -F dv/checkers/host_chk.f -F dv/unit/host_smoke/tb.f
# Checker failures are counted and reported in the test's single result line.
HOST_SMOKE_RUN := +verilator+error+limit+100 +verilator+seed+1

UNIT_TESTS += host_smoke
.PHONY: test-host_smoke
test-host_smoke:
	@mkdir -p $(BUILD)/unit/host_smoke
	$(VERILATOR) $(VL_SIM) --top-module bnf_host_smoke_tb -Mdir $(BUILD)/unit/host_smoke \
	  $(HOST_SMOKE_SRC)
	$(BUILD)/unit/host_smoke/Vbnf_host_smoke_tb $(RUN_FLAGS) $(HOST_SMOKE_RUN)

UNIT_TESTS += host_smoke_boot
.PHONY: test-host_smoke_boot
test-host_smoke_boot:
	@mkdir -p $(BUILD)/unit/host_smoke_boot
	$(VERILATOR) $(VL_SIM) --top-module bnf_host_smoke_tb -Mdir $(BUILD)/unit/host_smoke_boot \
	  -DBNF_CFG_BOOT $(HOST_SMOKE_SRC)
	$(BUILD)/unit/host_smoke_boot/Vbnf_host_smoke_tb $(RUN_FLAGS) $(HOST_SMOKE_RUN)
