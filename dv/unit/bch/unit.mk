# BCH unit testbench: built once per configuration, each test run on fixed seeds, each run its
# own make target (runs share the codec testbenches' run script).
#   make test-bch                         every test, both configurations
#   make test-bch-<cfg>                   one configuration (enterprise or boot)
#   make test-bch-<cfg>-<test>-<seed>     one run
#   make lint-bch                         Verilator -Wall and slang of each BCH unit
#   make elab-bch                         Yosys structural checks of each BCH unit
# The vectors are dv/tests/cases/bch_vectors_<cfg>.txt, written by
# dv/unit/bch/gen_bch_vectors.py (galois). Every unit is part of bnf_top (rtl/bnf.f), so make lint
# and make elab check them there; lint-bch and elab-bch check each unit alone and are run by
# hand.

BCH_TESTS := bch_units:1 bch_units:2 bch_b2b:1 bch_reset:1
BCH_RTL   := -Irtl/bch -F rtl/common/common.f -F rtl/bch/bch.f
BCH_CHK   := -F dv/checkers/common_chk.f -F dv/checkers/bch_chk.f
BCH_BIN    = $(BUILD)/unit/bch/$(1)/Vbnf_bch_tb
PREBUILD  += $(call BCH_BIN,enterprise) $(call BCH_BIN,boot)

$(BUILD)/unit/bch/%/Vbnf_bch_tb: $(call sim_deps,dv/unit/bch) dv/tests/cases/bch_vectors_%.txt
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) --timescale 1ns/1ps $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_bch_tb -Mdir $(@D) $(BCH_RTL) $(BCH_CHK) -F dv/unit/bch/tb.f \
	  > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_bch_tb) >> $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; echo "TEST FAILED: bch-$*: build failed"; exit 1; }

$(foreach c,enterprise boot,$(foreach t,$(BCH_TESTS),\
  $(eval $(call UNIT_RUN_RULE,bch,$(c),$(call BCH_BIN,$(c)),$(RUN_FLAGS),$(t)))))

.PHONY: test-bch test-bch-enterprise test-bch-boot
test-bch: test-bch-enterprise test-bch-boot
test-bch-enterprise: $(foreach t,$(BCH_TESTS),test-bch-enterprise-$(subst :,-,$(t)))
test-bch-boot: $(foreach t,$(BCH_TESTS),test-bch-boot-$(subst :,-,$(t)))

# Lint and structural checks of the BCH units, per configuration, until they join rtl/bnf.f
# (make lint and make elab read rtl/bnf.f only): Verilator -Wall of each unit, slang of the
# units with their bound checkers, and Yosys (read_slang) with the checks of syn/elab.ys
# (latches, combinational loops, undriven and multiply driven nets) on each unit.
BCH_G_enterprise := AXI_DW=128 T_MAX=8 P=16 WORD_W=8 SLOT_W=7 CTX_W=7 NUM_SRC=3
BCH_G_boot       := AXI_DW=64 T_MAX=4 P=4 WORD_W=9 SLOT_W=4 CTX_W=4 NUM_SRC=2
BCH_UNITS        := bnf_bch_enc bnf_bch_syn bnf_bch_bm bnf_bch_chien bnf_bch_eng
# parameters of a unit: the configuration's values that the unit has
bch_gsel  = $(filter $(if $(filter bnf_bch_bm,$(2)),T_MAX=%,$(if $(filter bnf_bch_enc \
              bnf_bch_syn,$(2)),AXI_DW=% T_MAX=% WORD_W=%,%)),$(BCH_G_$(1)))
bch_gchien = $(filter-out SLOT_W=% CTX_W=% NUM_SRC=%,$(BCH_G_$(1)))

define BCH_LINT_RULE
.PHONY: lint-bch-$(1)
lint-bch-$(1):
	@mkdir -p $(BUILD)/lint/bch
	@for u in $(BCH_UNITS); do \
	  case $$$$u in \
	    bnf_bch_chien) g="$(call bch_gchien,$(1))";; \
	    bnf_bch_bm) g="$(call bch_gsel,$(1),bnf_bch_bm)";; \
	    bnf_bch_enc|bnf_bch_syn) g="$(call bch_gsel,$(1),bnf_bch_enc)";; \
	    *) g="$(BCH_G_$(1))";; \
	  esac; \
	  $(VERILATOR) --lint-only -Wall -Irtl/include $(BCH_RTL) lint/verilator.vlt \
	    --top-module $$$$u $$$$(printf -- '-G%s ' $$$$g) \
	    > $(BUILD)/lint/bch/verilator_$(1)_$$$$u.log 2>&1 || \
	    { cat $(BUILD)/lint/bch/verilator_$(1)_$$$$u.log; echo "lint-bch $(1) $$$$u: FAILED"; \
	      exit 1; }; \
	done
	@$(SLANG) -Irtl/include --top bnf_bch_eng --top bnf_bch_enc --top bnf_bch_syn \
	  $(shell grep -v '^#' lint/slang.flags) $(BCH_RTL) $(BCH_CHK) \
	  $(foreach p,$(BCH_G_$(1)),-G $(p)) > $(BUILD)/lint/bch/slang_$(1).log 2>&1 || \
	  { cat $(BUILD)/lint/bch/slang_$(1).log; echo "lint-bch $(1) slang: FAILED"; exit 1; }
	@echo "lint-bch $(1): passed"

.PHONY: elab-bch-$(1)
elab-bch-$(1):
	@mkdir -p $(BUILD)/elab/bch
	@for u in bnf_bch_enc bnf_bch_syn bnf_bch_eng; do \
	  g="$$$$(if [ $$$$u = bnf_bch_eng ]; then echo '$(BCH_G_$(1))'; \
	       else echo '$(call bch_gsel,$(1),bnf_bch_enc)'; fi)"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/bch/$(1)_$$$$u.log -p "read_slang -Irtl/include \
	    $$$$(printf -- '-G %s ' $$$$g) $(BCH_RTL) --top $$$$u; \
	    hierarchy -check -top $$$$u; proc; opt_clean; check -assert; \
	    select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr t:\$$$$sr; \
	    stat -top $$$$u" || { echo "elab-bch $(1) $$$$u: FAILED (see \
	    $(BUILD)/elab/bch/$(1)_$$$$u.log)"; exit 1; }; \
	done
	@echo "elab-bch $(1): passed"
endef
$(foreach c,enterprise boot,$(eval $(call BCH_LINT_RULE,$(c))))

.PHONY: lint-bch elab-bch
lint-bch: lint-bch-enterprise lint-bch-boot
elab-bch: elab-bch-enterprise elab-bch-boot
