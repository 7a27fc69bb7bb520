# Smoke test of the channel sequencer and the PHY adapter, built for both
# configurations' parameters (enterprise-8ch, then boot-2ch with +define+BNF_FS_BOOT).
# The error limit is raised so that a bound checker failure reaches the test's own
# TEST FAILED line, which names the first failure. The +HOLD_SELFTEST runs inject payload
# changes on held ports and expect the bound checkers' hold properties to fire.
FLASH_SMOKE_SRC := -F rtl/common/common.f -F rtl/chseq/chseq.f -F rtl/phy/phy.f -F rtl/rlt/rlt.f \
                   -F dv/checkers/common_chk.f -F dv/checkers/flash_chk.f \
                   -F dv/unit/flash_smoke/tb.f
FLASH_SMOKE_RUN := $(RUN_FLAGS) +verilator+error+limit+1000
# $(1) test name, $(2) defines
define FLASH_SMOKE_BUILD
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ps/1ps --top-module bnf_flash_smoke_tb -Mdir $(@D) \
	  $(2) $(FLASH_SMOKE_SRC) > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_flash_smoke_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: $(1): build failed"; exit 1; }
endef

FLASH_SMOKE_ENT_BIN  := $(BUILD)/unit/flash_smoke_ent/Vbnf_flash_smoke_tb
FLASH_SMOKE_BOOT_BIN := $(BUILD)/unit/flash_smoke_boot/Vbnf_flash_smoke_tb
PREBUILD += $(FLASH_SMOKE_ENT_BIN) $(FLASH_SMOKE_BOOT_BIN)

$(FLASH_SMOKE_ENT_BIN): $(call sim_deps,dv/unit/flash_smoke)
	$(call FLASH_SMOKE_BUILD,flash_smoke-enterprise,)
$(FLASH_SMOKE_BOOT_BIN): $(call sim_deps,dv/unit/flash_smoke)
	$(call FLASH_SMOKE_BUILD,flash_smoke-boot,+define+BNF_FS_BOOT)

#   make test-flash_smoke           both configurations
UNIT_TESTS += flash_smoke-enterprise flash_smoke-boot
TEST_BIN_flash_smoke-enterprise := $(FLASH_SMOKE_ENT_BIN)
TEST_BIN_flash_smoke-boot       := $(FLASH_SMOKE_BOOT_BIN)
.PHONY: test-flash_smoke test-flash_smoke-enterprise test-flash_smoke-boot
test-flash_smoke: test-flash_smoke-enterprise test-flash_smoke-boot

test-flash_smoke-enterprise: $(FLASH_SMOKE_ENT_BIN)
	$(FLASH_SMOKE_ENT_BIN) $(FLASH_SMOKE_RUN) +verilator+seed+1
	$(FLASH_SMOKE_ENT_BIN) $(FLASH_SMOKE_RUN) +verilator+seed+3 +HOLD_SELFTEST

test-flash_smoke-boot: $(FLASH_SMOKE_BOOT_BIN)
	$(FLASH_SMOKE_BOOT_BIN) $(FLASH_SMOKE_RUN) +verilator+seed+2
	$(FLASH_SMOKE_BOOT_BIN) $(FLASH_SMOKE_RUN) +verilator+seed+4 +HOLD_SELFTEST
