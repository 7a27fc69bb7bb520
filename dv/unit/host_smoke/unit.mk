# Smoke test of the host side: register file, AXI master, queue manager, in both
# configurations (enterprise-8ch, and boot-2ch with a 64-bit AXI).
HOST_SMOKE_SRC := --timescale 1ns/1ps -Idv/unit/host_smoke -F rtl/common/common.f \
  -F rtl/axi/axi.f -F rtl/regs/regs.f -F rtl/qm/qm.f -F dv/checkers/common_chk.f \
  -F dv/checkers/host_chk.f -F dv/unit/host_smoke/tb.f
# Checker failures are counted and reported in the test's single result line.
HOST_SMOKE_RUN := +verilator+error+limit+100 +verilator+seed+1
# $(1) test name, $(2) defines
define HOST_SMOKE_BUILD
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --top-module bnf_host_smoke_tb -Mdir $(@D) $(2) \
	  $(HOST_SMOKE_SRC) > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_host_smoke_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: $(1): build failed"; exit 1; }
endef

HOST_SMOKE_BIN      := $(BUILD)/unit/host_smoke/Vbnf_host_smoke_tb
HOST_SMOKE_BOOT_BIN := $(BUILD)/unit/host_smoke_boot/Vbnf_host_smoke_tb
PREBUILD += $(HOST_SMOKE_BIN) $(HOST_SMOKE_BOOT_BIN)

$(HOST_SMOKE_BIN): $(call sim_deps,dv/unit/host_smoke)
	$(call HOST_SMOKE_BUILD,host_smoke,)
$(HOST_SMOKE_BOOT_BIN): $(call sim_deps,dv/unit/host_smoke)
	$(call HOST_SMOKE_BUILD,host_smoke_boot,-DBNF_CFG_BOOT)

UNIT_TESTS += host_smoke host_smoke_boot
TEST_BIN_host_smoke      := $(HOST_SMOKE_BIN)
TEST_BIN_host_smoke_boot := $(HOST_SMOKE_BOOT_BIN)
.PHONY: test-host_smoke test-host_smoke_boot
test-host_smoke: $(HOST_SMOKE_BIN)
	$(HOST_SMOKE_BIN) $(RUN_FLAGS) $(HOST_SMOKE_RUN)

test-host_smoke_boot: $(HOST_SMOKE_BOOT_BIN)
	$(HOST_SMOKE_BOOT_BIN) $(RUN_FLAGS) $(HOST_SMOKE_RUN)
