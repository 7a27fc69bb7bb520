# SymbiYosys proofs of the small control cells (bnf_fifo_sync, bnf_arb_rr, bnf_credit_cnt).
# `make formal` runs every dv/formal/*.sby (all of its tasks) in $(BUILD)/formal and fails when
# any task fails, errors or ends undecided. Usable on its own (make -f dv/formal/formal.mk) or
# included by the top Makefile; run from the repository root.
BUILD      ?= build
SBY        ?= sby
FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))
FORMAL_DIR  = $(abspath $(BUILD))/formal

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@fail=0; for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  ( cd dv/formal && $(SBY) -f --prefix $(FORMAL_DIR)/$$n $$n.sby ) \
	    > $(FORMAL_DIR)/$$n.log 2>&1; rc=$$?; \
	  grep -E 'DONE \(' $(FORMAL_DIR)/$$n.log | sed 's/^.*formal\//  /'; \
	  if [ $$rc -ne 0 ] || ! grep -q 'DONE (PASS' $(FORMAL_DIR)/$$n.log || \
	     grep -qE 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' $(FORMAL_DIR)/$$n.log; then \
	    echo "formal $$n: FAILED (log $(FORMAL_DIR)/$$n.log)"; fail=1; \
	  else \
	    echo "formal $$n: passed"; \
	  fi; \
	done; exit $$fail
