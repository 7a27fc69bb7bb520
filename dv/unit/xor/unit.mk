# Cross-die XOR parity unit tests, one build of each testbench per configuration
# (enterprise-8ch: 4 contexts, 128-bit words; boot-2ch: 2 contexts, 64-bit words):
# bnf_xor_tb, the context store with its bound checker (tests random, reset, rate), and
# bnf_xor_dma_tb, the DMA's host-to-slot half with the XOR engine and their checkers (tests
# stripe, mixed).
#   make test-xor                   every configuration, test and seed
XOR_DIR      = $(BUILD)/unit/xor
XOR_RUNS     := random:1 random:2 reset:1 reset:2 rate:1 stripe:1 mixed:1 mixed:2
XOR_G_enterprise := -GXOR_CTX=4 -GAXI_DW=128 -GZ_MAX=128 -GBC_MAX=144
XOR_G_boot       := -GXOR_CTX=2 -GAXI_DW=64 -GZ_MAX=32 -GBC_MAX=576

define XOR_BUILD_RULE
PREBUILD += $(XOR_DIR)/$(1)/Vbnf_xor_tb
$(XOR_DIR)/$(1)/Vbnf_xor_tb: $(call sim_deps,dv/unit/xor)
	@mkdir -p $$(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module bnf_xor_tb -Mdir $$(@D) \
	  $(XOR_G_$(1)) -F rtl/common/common.f -F rtl/xor/xor.f -F dv/checkers/common_chk.f \
	  dv/checkers/bnf_xor_store_chk.sv -F dv/unit/xor/tb.f > $$(@D)/build.log 2>&1 && \
	  $$(call vl_cxx,$$(@D),bnf_xor_tb) >> $$(@D)/build.log 2>&1 || { \
	  cat $$(@D)/build.log; echo "TEST FAILED: xor: build failed"; exit 1; }
endef
define XOR_DMA_BUILD_RULE
PREBUILD += $(XOR_DIR)/$(1)/dma/Vbnf_xor_dma_tb
$(XOR_DIR)/$(1)/dma/Vbnf_xor_dma_tb: $(call sim_deps,dv/unit/xor)
	@mkdir -p $$(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps --top-module bnf_xor_dma_tb -Mdir $$(@D) \
	  $(XOR_G_$(1)) -Irtl/include -F rtl/common/common.f -F rtl/bch/bch.f rtl/buf/bnf_dma_h2s_bch.v \
	  rtl/buf/bnf_dma_h2s_enc.v \
	  rtl/buf/bnf_dma_h2s.v -F rtl/xor/xor.f -F dv/checkers/common_chk.f \
	  dv/checkers/bnf_dma_h2s_chk.sv dv/checkers/bnf_dma_h2s_enc_chk.sv \
	  dv/checkers/bnf_dma_h2s_bch_chk.sv -F dv/checkers/bch_chk.f -F dv/checkers/xor_chk.f \
	  -F dv/unit/xor/tb_dma.f > $$(@D)/build.log 2>&1 && \
	  $$(call vl_cxx,$$(@D),bnf_xor_dma_tb) >> $$(@D)/build.log 2>&1 || { \
	  cat $$(@D)/build.log; echo "TEST FAILED: xor_dma: build failed"; exit 1; }
endef
$(foreach c,enterprise boot,$(eval $(call XOR_BUILD_RULE,$(c))))
$(foreach c,enterprise boot,$(eval $(call XOR_DMA_BUILD_RULE,$(c))))
xor_bin = $(if $(filter stripe mixed,$(1)),$(XOR_DIR)/$(2)/dma/Vbnf_xor_dma_tb,$(XOR_DIR)/$(2)/Vbnf_xor_tb)

# $(1) configuration, $(2) test, $(3) seed
define XOR_RUN_RULE
UNIT_TESTS += xor-$(1)-$(2)-$(3)
TEST_BIN_xor-$(1)-$(2)-$(3) := $(call xor_bin,$(2),$(1))
XOR_ALL += test-xor-$(1)-$(2)-$(3)
.PHONY: test-xor-$(1)-$(2)-$(3)
test-xor-$(1)-$(2)-$(3): $(call xor_bin,$(2),$(1))
	@$(call xor_bin,$(2),$(1)) $(RUN_FLAGS) +verilator+seed+$(3) +test=$(2) \
	  +verilator+error+limit+100 > $(XOR_DIR)/$(1)/run_$(2)-$(3).log 2>&1; rc=$$$$?; \
	  grep -E '^(TEST|MEASURE)' $(XOR_DIR)/$(1)/run_$(2)-$(3).log || \
	    { echo "TEST FAILED: xor $(1) $(2) $(3): no result line"; exit 1; }; exit $$$$rc
endef
XOR_ALL :=
$(foreach c,enterprise boot,$(foreach r,$(XOR_RUNS),$(eval $(call XOR_RUN_RULE,$(c),$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r)))))))
.PHONY: test-xor
test-xor: $(XOR_ALL)
