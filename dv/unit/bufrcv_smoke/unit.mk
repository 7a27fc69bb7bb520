# Smoke test of the buffer manager, DMA, soft-read combiner and recovery controller,
# built once per configuration (enterprise-8ch and boot-2ch). The checker error limit is raised
# so that the test prints its own TEST FAILED line naming the first checker failure.
BUFRCV_SMOKE_SRC := -F rtl/common/common.f -F rtl/bch/bch.f -F rtl/buf/buf.f -F rtl/ldpc/soft.f -F rtl/rcv/rcv.f \
  -F dv/checkers/common_chk.f -F dv/checkers/bufrcv_chk.f -F dv/unit/bufrcv_smoke/tb.f
BUFRCV_SMOKE_RUN := $(RUN_FLAGS) +verilator+seed+1 +verilator+error+limit+100
# $(1) build folder, $(2) defines
define BUFRCV_SMOKE_BUILD
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps $(2) --top-module bnf_bufrcv_smoke_tb \
	  -Mdir $(@D) $(BUFRCV_SMOKE_SRC) > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_bufrcv_smoke_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: $(1): build failed"; exit 1; }
endef

BUFRCV_SMOKE_BIN      := $(BUILD)/unit/bufrcv_smoke/Vbnf_bufrcv_smoke_tb
BUFRCV_SMOKE_BOOT_BIN := $(BUILD)/unit/bufrcv_smoke_boot/Vbnf_bufrcv_smoke_tb
PREBUILD += $(BUFRCV_SMOKE_BIN) $(BUFRCV_SMOKE_BOOT_BIN)

$(BUFRCV_SMOKE_BIN): $(call sim_deps,dv/unit/bufrcv_smoke)
	$(call BUFRCV_SMOKE_BUILD,bufrcv_smoke,)
$(BUFRCV_SMOKE_BOOT_BIN): $(call sim_deps,dv/unit/bufrcv_smoke)
	$(call BUFRCV_SMOKE_BUILD,bufrcv_smoke_boot,+define+BNF_SMOKE_BOOT)

UNIT_TESTS += bufrcv_smoke bufrcv_smoke_boot
TEST_BIN_bufrcv_smoke      := $(BUFRCV_SMOKE_BIN)
TEST_BIN_bufrcv_smoke_boot := $(BUFRCV_SMOKE_BOOT_BIN)
.PHONY: test-bufrcv_smoke test-bufrcv_smoke_boot
test-bufrcv_smoke: $(BUFRCV_SMOKE_BIN)
	$(BUFRCV_SMOKE_BIN) $(BUFRCV_SMOKE_RUN)

test-bufrcv_smoke_boot: $(BUFRCV_SMOKE_BOOT_BIN)
	$(BUFRCV_SMOKE_BOOT_BIN) $(BUFRCV_SMOKE_RUN)
