# Top-level tests: bnf_tb is built once per configuration into $(BUILD)/tb/<cfg> (with the RTL,
# every bound checker, the environment, the tests and the codec model's C++), and each test runs
# from it on a fixed seed, selected by +TEST. One make target per test and configuration:
#   make test-top-<test>-<cfg>      e.g. make test-top-program_read-enterprise
# TOP_ARGS adds plusargs to a run (e.g. TOP_ARGS=+VERBOSE=2).
# A long test made of independent phases runs as parts, each a test of its own that does the
# test's set-up and then its phases with their checks (+PART=<k>; the test's file lists them):
#   make test-top-<test>-p<k>-<cfg>  one part
#   make test-top-<test>-<cfg>       every part of the test

TOP_CFGS  := enterprise boot
# test:seed
TOP_LIST  := program_read:1 basic_cmds:2 mixed_random:3 axi_errors:4 reset_traffic:5 \
             read_latency:6 \
             invalid_desc:11 ring_wrap:13 cq_full:12 prefetch_depth:14 tag_reserve:15 \
             fetch_err:16 host_err:17 slot_pool:25 die_interleave:19 onfi_cmds:20 \
             timing_regs:21 busy_timeout:22 pe_fail:23 wcrc_err:24 read_throughput:26 \
             phy_pause:27 error_log:27 irq_coalesce:28 abort:29
# the recovery ladder, CRC miscorrection, re-reads and a later erase of their block
TOP_LIST  += recovery_tiers:31 crc_miscorrect:32 reread_erase:49
# a first read that does not fit and the re-reads of its channel, then of its own die
TOP_LIST  += progress_lane:49 progress_same_die:49
TOP_LIST  += suspend_latency:30 suspend_read:31 suspend_cross:32 suspend_bound:33 suspend_soft:34
# the register read-outs of suspends, die states and code-table rejects; a code-table header
# written between the combiner's and the min-sum decoder's acceptance of a pair
TOP_LIST  += die_susp_regs:40 ctab_reject:41 ctab_window:49
# multi-plane operations, cache-read chains, program throughput
TOP_LIST  += multiplane_program:41 multiplane_read:42 multiplane_erase:43 cache_read:44 \
             cache_read_timeout:45 program_throughput:46
TOP_LIST  += suspend_mix:35 cache_read_timeout_array:47 busy_timeout_window:48
# a program whose close of a chain left open times out: its staged slots are freed
TOP_LIST  += cache_close_timeout:50
# the outer BCH code's strength field and write path (BCH parity staged, encoded, programmed)
TOP_LIST  += bch_write:51
# the outer BCH code's read path: the error floor with BCH off and on at low iteration limits,
# and CRC mismatches after a BCH miscorrection or with zero syndromes
TOP_LIST  += bch_floor:58 bch_miscorrect:59
# the outer BCH read path: syndrome checks, a failing correction engine job per codeword, BCH
# registers
TOP_LIST  += bch_read_smoke:52
# Runs of a test with plusargs of their own, each a test of its own: TOP_TEST_<run> names the
# test, TOP_ARGS_<run> adds the plusargs. mixed_random_clk_per_ch: mixed_random with one PHY
# clock per channel (bnf_tb, +PHY_CLK_PER_CH), the crossing stimulus of eight distinct PHY
# clocks at enterprise-8ch (the other runs share two; Test plan, "Simulation cost").
TOP_LIST  += mixed_random_clk_per_ch:3
TOP_TEST_mixed_random_clk_per_ch := mixed_random
TOP_ARGS_mixed_random_clk_per_ch := +PHY_CLK_PER_CH
# read-level tracking: tracked offsets in reads and the ladder, the update on retry success;
# the sweep (opcode 09h): one sweep of one codeword with a result area and apply (smoke), tracked
# offsets from sweeps, and sweeps refused, aborted, to an offline die, behind a suspended
# program, cut by reset
TOP_LIST  += read_level_retry:51 read_level_track:52 read_level_sweep_smoke:53 \
             read_level_sweep:53 read_level_sweep_err:54
# cross-die XOR parity: stripes and rebuilds, failed members, incomplete stripes, aborts, a mix
# with host reads and suspends, and the two targets (rebuild latency, member programs' PHY
# data-busy against the same run without stripes); a reset under stripe and rebuild traffic, a
# reset while a rebuild's member reads sit in the decoders; more rebuild reads outstanding than
# there are tags
TOP_LIST  += xor_stripe:51 xor_double_fail:52 xor_incomplete:53 xor_abort:54 xor_mix:55 \
             xor_rebuild_latency:56 xor_prog_throughput:57 xor_reset:58 xor_rebuild_tags:59 \
             xor_reset_decode:60
# the covergroup bins no other test aims at: every opcode on every ring and status polls of a busy
# die and of an open cache-read chain; the recovery tiers with the codes other than code 0
TOP_LIST  += ring_matrix:58 tier_code:59
# a completion-ring base with its low four bits set (entries at the aligned base); a code that
# the encoder's and bit-flip decoders' code-table copies refuse (not loaded, its commands
# INVALID)
TOP_LIST  += cq_base_offset:61 ctab_unusable:62
# a multi-plane read that gives its die back to a re-read; a multi-plane program and erase
# suspended for a read, with their per-plane status after the resume
TOP_LIST  += mp_read_giveback:63 mp_suspend:64
# a completion ring set up again while it holds completions; a host read behind programs that
# wait for their host data; rebuild reads under a tag reserve that leaves their member reads
# no tag; a coalescing setting lowered below the entries or time already counted
TOP_LIST  += cq_reset_held:61 read_behind_staging:62 xor_rebuild_reserve:63 irq_coal_lower:64
# the die scheduler's ordering: an aged erase and an aged background read against streams of
# younger programs and host reads, a suspend with a read of the busy block queued, sequential
# page pairs of one block pair, a first read refused its slots while the re-reads it waits for
# are queued behind another first read (boot-2ch only: its 16 slots; a hang ends in the
# watchdog)
TOP_LIST  += age_erase:61 age_bg_read:62 suspend_same_block:63 pair_sequential:64 \
             progress_behind_reads:65
TOP_CFGS_progress_behind_reads := boot
TOP_ARGS_progress_behind_reads := +WATCHDOG=800000
# a program (part 0) or an erase (part 1) waiting on a die whose suspended program ended with
# reads queued, behind a stream of reads of that die (a hold without bound ends in the
# watchdog at the latest)
TOP_LIST  += rdfirst_bound:66
TOP_ARGS_rdfirst_bound := +WATCHDOG=1000000
# a host read aborted before the operation's busy wait: the suspend decided for it is withdrawn,
# and a later read gets the operation's one suspend in time; a program (part 0), a multi-plane
# program (part 1), an erase (part 2)
TOP_LIST  += suspend_read_left:67
# mp_read_giveback runs at boot-2ch only: at enterprise-8ch the decoders fail die 0's codewords
# while its page is still on the bus, so its re-read is queued before the die is free and goes
# before the pair, which then finds the slots the re-reads free (the case is not built)
TOP_CFGS_mp_read_giveback := boot
# the parts of the split tests
TOP_PARTS_multiplane_program := 0 1 2
TOP_PARTS_multiplane_read    := 0 1
TOP_PARTS_ctab_reject        := 0 1
TOP_PARTS_abort              := 0 1
TOP_PARTS_suspend_cross      := 0 1
TOP_PARTS_die_susp_regs      := 0 1
TOP_PARTS_read_level_sweep_err := 0 1 2 3 4
TOP_PARTS_age_bg_read        := 0 1
TOP_PARTS_pair_sequential    := 0 1
TOP_PARTS_suspend_same_block := 0 1
TOP_PARTS_rdfirst_bound      := 0 1
TOP_PARTS_suspend_read_left  := 0 1 2
top_name  = $(word 1,$(subst :, ,$(1)))
top_seed  = $(word 2,$(subst :, ,$(1)))
# The configurations of one TOP_LIST entry: TOP_CFGS_<test> where a test's case exists only in
# some of them, TOP_CFGS otherwise.
top_cfgs  = $(or $(TOP_CFGS_$(call top_name,$(1))),$(TOP_CFGS))
# The test names of one TOP_LIST entry: the test, or each of its parts.
top_units = $(if $(TOP_PARTS_$(call top_name,$(1))),$(foreach k,$(TOP_PARTS_$(call top_name,$(1))),\
              $(call top_name,$(1))-p$(k)),$(call top_name,$(1)))
TOP_TESTS += $(foreach t,$(TOP_LIST),$(foreach u,$(call top_units,$(t)),\
               $(foreach c,$(call top_cfgs,$(t)),top-$(u)-$(c))))

TOP_RTL_F      ?= rtl/bnf.f
TOP_CHK_F      ?= dv/checkers/checkers.f
TOP_CHK_OWN    := dv/checkers/bnf_axi_protocol_chk.sv dv/checkers/bnf_apb_protocol_chk.sv \
                  dv/checkers/bnf_phy_protocol_chk.sv
TOP_CHK_LISTED := $(addprefix dv/checkers/,$(shell sed -n 's/^ *\([A-Za-z0-9_]*\.sv\) *$$/\1/p' \
                    $(TOP_CHK_F) 2>/dev/null))
TOP_CHK        := $(filter-out $(TOP_CHK_LISTED),$(TOP_CHK_OWN))
TOP_CPP        := dv/model/bnf_codec_model.cpp dv/model/bnf_model_dpi.cpp \
                  dv/model/bnf_bch_model.cpp dv/model/bnf_bch_dpi.cpp
TOP_VL         := --timescale 1ns/1fs --coverage-user
TOP_DEPS       := $(call sim_deps,dv/tb dv/env dv/tests dv/coverage)

$(BUILD)/tb/%/Vbnf_tb: $(TOP_DEPS)
	@mkdir -p $(@D)
	@$(VERILATOR) $(VL_SIM) $(TOP_VL) $(if $(filter boot,$*),-DBNF_CFG_BOOT) \
	  --top-module bnf_tb -Mdir $(@D) -F $(TOP_RTL_F) -F $(TOP_CHK_F) $(TOP_CHK) \
	  -F dv/tb/tb.f $(TOP_CPP) > $(@D)/build.log 2>&1 && \
	  $(call vl_cxx,$(@D),bnf_tb) >> $(@D)/build.log 2>&1 || \
	  { grep -E '%Error|error:' $(@D)/build.log | head -20; \
	    echo "TEST FAILED: top-$*: testbench build failed (see $(@D)/build.log)"; exit 1; }

PREBUILD += $(foreach c,$(TOP_CFGS),$(BUILD)/tb/$(c)/Vbnf_tb)

# $(1) test, $(2) seed, $(3) configuration, $(4) part (empty: the whole test)
define TOP_RULE
TEST_BIN_top-$(1)$(if $(4),-p$(4))-$(3) := $(BUILD)/tb/$(3)/Vbnf_tb
.PHONY: test-top-$(1)$(if $(4),-p$(4))-$(3)
test-top-$(1)$(if $(4),-p$(4))-$(3): $(BUILD)/tb/$(3)/Vbnf_tb
	@mkdir -p $(BUILD)/tb/$(3)/cov
	@$(BUILD)/tb/$(3)/Vbnf_tb $(RUN_FLAGS) +verilator+seed+$(2) +verilator+error+limit+100 \
	  +verilator+coverage+file+$(BUILD)/tb/$(3)/cov/$(1)$(if $(4),-p$(4)).dat \
	  +TEST=$(or $(TOP_TEST_$(1)),$(1)) +SEED=$(2) $(if $(4),+PART=$(4)) $(TOP_ARGS_$(1)) \
	  $(TOP_ARGS)
endef
# $(1) test, $(2) configuration, $(3) parts
define TOP_PARTS_RULE
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2): $(foreach k,$(3),test-top-$(1)-p$(k)-$(2))
endef
$(foreach t,$(TOP_LIST),$(foreach c,$(call top_cfgs,$(t)),\
  $(if $(TOP_PARTS_$(call top_name,$(t))),\
    $(foreach k,$(TOP_PARTS_$(call top_name,$(t))),\
      $(eval $(call TOP_RULE,$(call top_name,$(t)),$(call top_seed,$(t)),$(c),$(k))))\
    $(eval $(call TOP_PARTS_RULE,$(call top_name,$(t)),$(c),$(TOP_PARTS_$(call top_name,$(t))))),\
    $(eval $(call TOP_RULE,$(call top_name,$(t)),$(call top_seed,$(t)),$(c))))))

# Coverage of the top-level runs of one configuration, merged into one database (read it with
# verilator_coverage; the covergroup bins are the "covergroup" points):
#   make cov-top-<cfg>
define TOP_COV_RULE
.PHONY: cov-top-$(1)
cov-top-$(1):
	@verilator_coverage -write $(BUILD)/tb/$(1)/cov/merged.dat \
	  $$(filter-out %/merged.dat,$$(wildcard $(BUILD)/tb/$(1)/cov/*.dat))
	@echo "coverage of the top-level runs ($(1)): $(BUILD)/tb/$(1)/cov/merged.dat"
endef
$(foreach c,$(TOP_CFGS),$(eval $(call TOP_COV_RULE,$(c))))
