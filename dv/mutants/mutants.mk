# Mutant check (the Test plan page, "Mutants"): each row of dv/mutants/mutants.tsv, a one-line
# RTL fault, is applied to a copy of the tree in $(BUILD)/mutants/<id> and run against its test;
# the check fails if a mutant survives (beyond the table's waivers) or a row cannot run.
#   make mutants                      every row, MUTANT_PAR rows at a time (default 1)
#   make mutants MUTANTS=M01,M07      those rows only
#   make mutant-bin-<test>            prints the simulation models of test-<test>
# MUTANT_LIMIT: wall-clock seconds of one build or one run (default 2400).
MUTANT_PAR   ?= 1
MUTANT_LIMIT ?= 2400
MUTANTS      ?=

.PHONY: mutants
mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(JOBS) --par $(MUTANT_PAR) \
	  --limit $(MUTANT_LIMIT) $(if $(MUTANTS),--only $(MUTANTS)) dv/mutants/mutants.tsv

mutant-bin-%:
	@echo $(TEST_BIN_$*)
