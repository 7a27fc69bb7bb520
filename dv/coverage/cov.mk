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
