# Smoke test of the channel sequencer and the PHY adapter, built for both
# configurations' parameters (enterprise-8ch, then boot-2ch with +define+BNF_FS_BOOT).
# The error limit is raised so that a bound checker failure reaches the test's own
# TEST FAILED line, which names the first failure. The +HOLD_SELFTEST runs inject payload
# changes on held ports and expect the bound checkers' hold properties to fire.
UNIT_TESTS += flash_smoke
FLASH_SMOKE_SRC := -F rtl/common/common.f -F rtl/chseq/chseq.f -F rtl/phy/phy.f \
                   -F dv/checkers/common_chk.f -F dv/checkers/flash_chk.f \
                   -F dv/unit/flash_smoke/tb.f
FLASH_SMOKE_VL  := $(VERILATOR) $(VL_SIM) --timescale 1ps/1ps --top-module bnf_flash_smoke_tb
FLASH_SMOKE_RUN := $(RUN_FLAGS) +verilator+error+limit+1000
.PHONY: test-flash_smoke
test-flash_smoke:
	mkdir -p $(BUILD)/unit/flash_smoke_ent $(BUILD)/unit/flash_smoke_boot
	$(FLASH_SMOKE_VL) -Mdir $(BUILD)/unit/flash_smoke_ent $(FLASH_SMOKE_SRC)
	$(BUILD)/unit/flash_smoke_ent/Vbnf_flash_smoke_tb $(FLASH_SMOKE_RUN) +verilator+seed+1
	$(BUILD)/unit/flash_smoke_ent/Vbnf_flash_smoke_tb $(FLASH_SMOKE_RUN) +verilator+seed+3 \
	  +HOLD_SELFTEST
	$(FLASH_SMOKE_VL) -Mdir $(BUILD)/unit/flash_smoke_boot +define+BNF_FS_BOOT $(FLASH_SMOKE_SRC)
	$(BUILD)/unit/flash_smoke_boot/Vbnf_flash_smoke_tb $(FLASH_SMOKE_RUN) +verilator+seed+2
	$(BUILD)/unit/flash_smoke_boot/Vbnf_flash_smoke_tb $(FLASH_SMOKE_RUN) +verilator+seed+4 \
	  +HOLD_SELFTEST
