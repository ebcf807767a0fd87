# ============================================================================
# cov.mk : coverage check over the test runs
# ============================================================================
# Included by the Makefile after dv/sim.mk. The test builds collect coverage
# themselves, so the targets below pick the runs of a check and read the data
# that those runs leave in $(COV_DATA).

COV_GOAL ?= 90

.PHONY: coverage coverage-check coverage-report $(addprefix coverage-,$(VARIANTS)) \
        $(addprefix coverage-check-,$(VARIANTS)) $(addprefix coverage-units-,$(VARIANTS)) \
        $(addprefix coverage-check-units-,$(VARIANTS))

# ----------------------------------------------------------------------------
# Runs and their data files
# ----------------------------------------------------------------------------
cov_unit_runs = $(foreach unit,$(UNITS),unit-run-$(1)-$(unit))
cov_unit_data = $(foreach unit,$(UNITS),$(COV_DATA)/unit_$(1)_$(unit).dat)
cov_top_runs  = $(addprefix top-$(1)-,$($(1)_NAMES))
cov_top_data  = $(foreach name,$($(1)_NAMES),$(COV_DATA)/top_$(1)_$(name).dat)

# The check reads exactly the files of its runs, so that a run that left no
# data fails it and no file of an earlier run is counted.
COV_CHECK = python3 dv/coverage.py --goal $(COV_GOAL) --out $(COV_ROOT)

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
# `make test` runs coverage-check after every unit and top-level run of both
# builds. A check of one build alone prints its own table and bins.
coverage-check: $(foreach variant,$(VARIANTS),$(call cov_unit_runs,$(variant)) $(call cov_top_runs,$(variant)))
	@start=$(now); \
	  $(COV_CHECK) $(foreach variant,$(VARIANTS),$(call cov_unit_data,$(variant)) $(call cov_top_data,$(variant))); \
	  status=$$?; $(call log_job,coverage check); exit $$status

define cov_rules
coverage-check-$(1): $(call cov_unit_runs,$(1)) $(call cov_top_runs,$(1))
	@start=$$(now); \
	  $$(COV_CHECK) --build $(1) $(call cov_unit_data,$(1)) $(call cov_top_data,$(1)); \
	  status=$$$$?; $$(call log_job,coverage check-$(1)); exit $$$$status

# The unit benches alone give a lower bound of the merged line and branch
# figures, and their cover group bins are printed without a check.
coverage-check-units-$(1): $(call cov_unit_runs,$(1))
	@start=$$(now); \
	  $$(COV_CHECK) --build $(1) --units-only --name coverage-units $(call cov_unit_data,$(1)); \
	  status=$$$$?; $$(call log_job,coverage units-$(1)); exit $$$$status

coverage-$(1): test-top-$(1) unit-tests-$(1) coverage-check-$(1)

coverage-units-$(1): unit-tests-$(1) coverage-check-units-$(1)
endef

$(foreach variant,$(VARIANTS),$(eval $(call cov_rules,$(variant))))

coverage: test

# the data of the latest runs, without running anything
coverage-report:
	@$(COV_CHECK) $(COV_DATA)
