# SymbiYosys proofs: the synchronous and asynchronous FIFOs, the round-robin arbiter and the
# credit counter (common cells), the slot credits of the buffer manager (bnf_buf_pool) and the
# tag free list of the queue manager (bnf_qm_intake).
# `make formal` runs every task of every dv/formal/*.sby, one make target per task
# (formal-<block>-<task>, in parallel under make -j), in $(BUILD)/formal, and fails when any task
# fails, errors, times out or ends undecided (anything but a PASS by sby, which also fails when
# sby or a solver is missing). Usable on its own (make -f dv/formal/formal.mk) or included by the
# top Makefile; run from the repository root.
BUILD       ?= build
SBY         ?= sby
FORMAL_SBY  := $(sort $(wildcard dv/formal/*.sby))
FORMAL_DIR   = $(abspath $(BUILD))/formal
# The tasks of one .sby file: the lines of its [tasks] section.
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z0-9_]/p}' $(1))
FORMAL_RUNS := $(foreach f,$(FORMAL_SBY),$(foreach t,$(call formal_tasks,$(f)),\
                 $(basename $(notdir $(f)))@$(t)))

.PHONY: formal $(addprefix formal-,$(subst @,-,$(FORMAL_RUNS)))
formal: $(addprefix formal-,$(subst @,-,$(FORMAL_RUNS)))
	@echo "formal: $(words $(FORMAL_RUNS)) tasks passed"

# $(1) block (the .sby name), $(2) task. Each task gets a prefix folder of its own: sby keeps
# one status database per prefix, and tasks of one .sby file running at once under one prefix
# can corrupt it (sqlite "database disk image is malformed").
define FORMAL_RULE
formal-$(1)-$(2):
	@mkdir -p $(FORMAL_DIR)/$(1)-$(2)
	@t0=$$$$(date +%s); \
	( cd dv/formal && TMPDIR=$$$${TMPDIR:-/tmp} $(SBY) -f --prefix $(FORMAL_DIR)/$(1)-$(2)/$(1) \
	  $(1).sby $(2) ) > $(FORMAL_DIR)/$(1)_$(2).log 2>&1; rc=$$$$?; \
	dt=$$$$(( $$$$(date +%s) - t0 )); \
	if [ $$$$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$(1)_$(2).log; then \
	  echo "formal $(1) $(2): passed ($$$${dt} s)"; \
	else \
	  grep -E 'DONE \(|failed assertion' $(FORMAL_DIR)/$(1)_$(2).log | sed 's/^.*\] //'; \
	  echo "formal $(1) $(2): FAILED (rc $$$$rc, log $(FORMAL_DIR)/$(1)_$(2).log)"; exit 1; \
	fi
endef
$(foreach r,$(FORMAL_RUNS),$(eval $(call FORMAL_RULE,$(word 1,$(subst @, ,$(r))),$(word 2,$(subst @, ,$(r))))))
