# Read-out of the functional coverage of the top-level runs of one configuration: merges the
# databases of the runs (cov-top-<cfg>), then prints every bin of every covergroup of bnf_cov.sv
# with its hit count and the bins not hit; fails on a line of the database it cannot parse and
# on a covergroup without points (never constructed). Not part of `make test`.
#   make cov-report-top-<cfg>
define COV_REPORT_RULE
.PHONY: cov-report-top-$(1)
cov-report-top-$(1): cov-top-$(1)
	@$(PYTHON) dv/coverage/cov_report.py $(BUILD)/tb/$(1)/cov/merged.dat
endef
$(foreach c,$(TOP_CFGS),$(eval $(call COV_REPORT_RULE,$(c))))

# Code coverage of the RTL (lines and branches) and the covergroups, over the tests of
# `make test` run on coverage models of their own:
#   make coverage                   every configuration of COV_CFGS (boot, then enterprise)
#   make coverage COV_CFGS=boot     one configuration
#   make coverage COV_CFGS=enterprise COV_ONLY='top-abort-* ms-*'
#                                   only the tests that match a pattern (the report lists the
#                                   tests not run, and a partial run is not a pass)
#   make coverage-report            the report again, from the run folders of the last runs
# The models are the test models built with --coverage-line into $(BUILD)/cov (the same rules
# and file lists, run by a make with BUILD=$(BUILD)/cov), so the models of `make test` are
# neither reused nor changed. dv/coverage/code_cov.py builds them, runs each test as `make test`
# does (same seeds, arguments and time limit), merges the databases per configuration and over
# all, and prints lines and branches per RTL unit folder and in total, with the exclusions of
# dv/coverage/exclusions.txt, and the covergroups. It fails under COV_MIN percent of lines or
# branches in total or in any unit, on a test run that failed (other than a listed known
# failure) or wrote no database, on a test not run, and on a database or exclusion line it
# cannot parse.
COV_BUILD  := $(BUILD)/cov
COV_CFGS   ?= boot enterprise
COV_MIN    ?= 90
COV_ONLY   ?=
# COV_RESUME=1 keeps the finished runs of the last run and runs the rest; COV_UNIT_FIRST=1 runs
# the unit tests before the top-level tests (a run that may be cut short then has every unit's
# own tests); by default the longest tests start first.
COV_RESUME ?=
COV_UNIT_FIRST ?=
# COV_SHORT_FIRST=1 starts the shortest tests first (the most tests in a run cut short).
COV_SHORT_FIRST ?=
# COV_BUSY_PIDS: the simulations of a stopped run that are still going; each holds one of the
# JOBS slots until it ends.
COV_BUSY_PIDS ?=
# COV_SKIP: tests not to run (shell wildcards), such as those of the simulations above; their
# runs are read all the same.
COV_SKIP ?=
COV_VL_SIM := $(VL_SIM) --coverage-line
# The code run once (VL_OPT_SLOW) holds the registration of every coverage point in a few very
# large functions: at -O1 one of them (8.9 MB of C++) compiled for more than 17 minutes on a
# loaded machine without finishing, at -O0 the whole top-level boot-2ch model built in about two;
# the evaluation code keeps VL_OPT_FAST.
COV_OPT_SLOW ?= -O0
# A unit test counts when it simulates RTL (its model is built under $(BUILD)/unit); the model
# tests of dv/model do not. Unit tests of no configuration (the common cells, the asynchronous
# FIFO and the slot pool at boot-2ch size) count with boot.
cov_unit   = $(foreach t,$(UNIT_TESTS),$(if $(filter $(BUILD)/unit/%,$(TEST_BIN_$(t))),$(t)))
cov_boot   = $(foreach t,$(call cov_unit),$(if $(findstring -boot-,$(t))$(filter %-boot %_boot \
               buf_pool-% common_cells fifo_async-%,$(t)),$(t)))
COV_TESTS_boot       := $(filter top-%-boot,$(TOP_TESTS)) $(call cov_boot)
COV_TESTS_enterprise := $(filter top-%-enterprise,$(TOP_TESTS)) \
                        $(filter-out $(COV_TESTS_boot),$(call cov_unit))

# The tests of one configuration, one line per test: the test, then the files it runs
# from. Read by code_cov.py through a make with BUILD=$(COV_BUILD), which then builds each model
# with VL_SIM=$(COV_VL_SIM).
define COV_MODELS_RULE
.PHONY: cov-list-$(1)
cov-list-$(1):
	@printf '%s\n' $(foreach t,$(COV_TESTS_$(1)),"$(t) $(TEST_BIN_$(t))")
endef
$(foreach c,$(TOP_CFGS),$(eval $(call COV_MODELS_RULE,$(c))))

COV_ARGS = --make "$(MAKE)" --build $(COV_BUILD) --jobs $(JOBS) --min $(COV_MIN) \
           --timeout $(TEST_TIMEOUT) --vl-sim="$(COV_VL_SIM)" --opt-slow="$(COV_OPT_SLOW)" \
           --run-flags="$(RUN_FLAGS)" \
           --exclusions dv/coverage/exclusions.txt \
           $(foreach c,$(COV_CFGS),--cfg $(c)) $(foreach p,$(COV_ONLY),--only '$(p)') \
           $(if $(COV_RESUME),--resume) $(if $(COV_UNIT_FIRST),--unit-first) \
           $(if $(COV_SHORT_FIRST),--short-first) \
           $(foreach p,$(COV_BUSY_PIDS),--busy-pid $(p)) $(foreach p,$(COV_SKIP),--skip '$(p)')
.PHONY: coverage coverage-report
coverage:
	@$(PYTHON) dv/coverage/code_cov.py $(COV_ARGS)

coverage-report:
	@$(PYTHON) dv/coverage/code_cov.py --report-only $(COV_ARGS)
