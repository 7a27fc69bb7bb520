# Common-cell unit tests: one build of every cell test (selected with +test), one build of the
# RAM test on the BNF_ASAP7 macro tiling, and the CRC-32 vectors written by zlib at build time.
UNIT_TESTS += common_cells

CC_DIR   = $(BUILD)/unit/common_cells
CC_TESTS = crc32_dw8 crc32_dw16 crc32_dw24 crc32_dw128 prbs_w1 prbs_w16 prbs_w128 \
           rotator_z128_e1 rotator_z32_e3 rotator_z2_e1 ram fifo_sync_w8_d4 fifo_sync_w5_d2 \
           arb_rr_n5 arb_rr_n2 arb_prio_n7 credit_cnt_m5 popcount_w100 or_tree_w100_f4 \
           sync_pulse_s2 rst_sync_s3 clk_gate

CC_MAIN_BIN  = $(CC_DIR)/main/Vbnf_common_cells_tb
CC_ASAP7_BIN = $(CC_DIR)/asap7/Vbnf_common_cells_asap7_tb
PREBUILD    += $(CC_MAIN_BIN) $(CC_ASAP7_BIN)
TEST_BIN_common_cells = $(CC_MAIN_BIN) $(CC_ASAP7_BIN) $(CC_DIR)/crc32_vectors.txt

$(CC_DIR)/crc32_vectors.txt: dv/unit/common_cells/gen_crc32_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) dv/unit/common_cells/gen_crc32_vectors.py --out $@

$(CC_MAIN_BIN): $(call sim_deps,dv/unit/common_cells)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ps/1ps --top-module bnf_common_cells_tb -Mdir $(@D) \
	  -F rtl/common/common.f -F dv/checkers/common_chk.f -F dv/unit/common_cells/tb.f \
	  > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_common_cells_tb) >> $(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; echo "TEST FAILED: common_cells: build failed"; exit 1; }

$(CC_ASAP7_BIN): $(call sim_deps,dv/unit/common_cells)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ps/1ps +define+BNF_ASAP7 \
	  --top-module bnf_common_cells_asap7_tb -Mdir $(@D) \
	  rtl/common/bnf_ram_1p.v rtl/common/bnf_ram_1p_macro.v rtl/common/bnf_ram_2p.v \
	  rtl/common/bnf_ram_2p_macro.v -F dv/common/asap7_models.f \
	  dv/checkers/bnf_chk_pkg.sv dv/checkers/bnf_ram_1p_chk.sv dv/checkers/bnf_ram_2p_chk.sv \
	  -F dv/unit/common_cells/tb_asap7.f > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_common_cells_asap7_tb) >> $(@D)/build.log 2>&1 || \
	  { cat $(@D)/build.log; echo "TEST FAILED: common_cells: asap7 build failed"; exit 1; }

.PHONY: test-common_cells
test-common_cells: $(TEST_BIN_common_cells)
	@fail=0; seed=1; for t in $(CC_TESTS); do \
	  $(CC_DIR)/main/Vbnf_common_cells_tb $(RUN_FLAGS) +verilator+seed+$$seed \
	    +verilator+error+limit+1000 +test=$$t +crc_vectors=$(CC_DIR)/crc32_vectors.txt \
	    > $(CC_DIR)/$$t.log 2>&1 || fail=1; \
	  grep -E '^TEST' $(CC_DIR)/$$t.log || { echo "TEST FAILED: $$t: no result line"; fail=1; }; \
	  seed=$$((seed + 1)); \
	done; \
	$(CC_DIR)/asap7/Vbnf_common_cells_asap7_tb $(RUN_FLAGS) +verilator+seed+$$seed \
	  +verilator+error+limit+1000 > $(CC_DIR)/ram_asap7.log 2>&1 || fail=1; \
	grep -E '^TEST' $(CC_DIR)/ram_asap7.log || { echo "TEST FAILED: ram_asap7: no result line"; \
	  fail=1; }; \
	exit $$fail
