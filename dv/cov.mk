# ============================================================================
# cov.mk : coverage of the unit and top-level tests, outside CI
# ============================================================================
# Included by the Makefile after dv/sim.mk. Every bench and both harnesses are
# built again with line, branch and user coverage and the cover checkers,
# which the normal builds leave out.

COV_ROOT       := $(BUILD_ROOT)/cov
COV_DATA       := $(COV_ROOT)/data
COV_VFLAGS     := --coverage-line --coverage-toggle --coverage-user
# Toggle points carry no goal, and in the harness they add about 60 % to the
# C++ of the design, so only the unit benches collect them.
COV_SIM_VFLAGS := --coverage-line --coverage-user
COV_CHECKERS   := $(UNIT_CHECKERS) $(wildcard dv/checkers/ut_cov_*.sv)
COV_TIMEOUT    ?= 3600
COV_GOAL       ?= 90

.PHONY: coverage coverage-runs coverage-report $(addprefix coverage-,$(VARIANTS)) \
        $(addprefix coverage-units-,$(VARIANTS))

# ----------------------------------------------------------------------------
# Benches and harnesses
# ----------------------------------------------------------------------------
$(foreach variant,$(VARIANTS),$(foreach unit,$(UNITS),\
  $(eval $(call unit_rule,$(variant),$(unit),$(COV_ROOT)/unit,$(COV_VFLAGS),$(COV_CHECKERS),cov,$(COV_DATA)))))

$(foreach variant,$(VARIANTS),\
  $(eval $(call sim_build,$(variant),$(COV_ROOT)/$(variant),$(COV_SIM_VFLAGS),$(COV_CHECKERS))))

$(eval $(call sim_suite,cov-quote,$(COV_ROOT)/quote,tests.txt,$(COV_TIMEOUT),$(COV_DATA)))
$(eval $(call sim_suite,cov-spread,$(COV_ROOT)/spread,tests_spread.txt,$(COV_TIMEOUT),$(COV_DATA)))

# ----------------------------------------------------------------------------
# Runs and report
# ----------------------------------------------------------------------------
# A failing run still leaves its data, so the runs are made with -k and the
# report counts the data files it found. The target fails when a build or a
# run failed, even if the figures meet the goal. `make coverage-spread` (or
# -quote) measures one build alone.
cov_verdict = [ $$runs = 0 ] || echo "FAIL $(1): a build or run failed, see above"; \
  [ $$runs = 0 ] && [ $$report = 0 ]
cov_runs = $(COV_ROOT)/$(1)/ut_sim test-top-cov-$(1) $(foreach unit,$(UNITS),cov-run-$(1)-$(unit))
cov_count = $(words $(UNITS) $($(1)_NAMES))

coverage-runs: $(call cov_runs,spread) $(call cov_runs,quote)

coverage:
	@rm -rf $(COV_DATA)
	+@$(MAKE) --no-print-directory -k coverage-runs; runs=$$?; \
	  python3 dv/coverage.py --goal $(COV_GOAL) --out $(COV_ROOT) \
	    --expect $(words $(foreach variant,$(VARIANTS),$(UNITS)) $(quote_NAMES) $(spread_NAMES)) $(COV_DATA); \
	  report=$$?; $(call cov_verdict,coverage)

$(addprefix coverage-,$(VARIANTS)): coverage-%:
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/unit_$*_*.dat $(COV_DATA)/cov-$*_*.dat
	+@$(MAKE) --no-print-directory -k $(call cov_runs,$*); runs=$$?; \
	  python3 dv/coverage.py --goal $(COV_GOAL) --out $(COV_ROOT) --build $* \
	    --expect $(call cov_count,$*) $(COV_DATA); \
	  report=$$?; $(call cov_verdict,coverage-$*)

# The unit benches of one build alone, without the harness build and the
# top-level runs. Their line and branch figures are a lower bound of the
# merged ones, and the cover group bins are printed without a check.
$(addprefix coverage-units-,$(VARIANTS)): coverage-units-%:
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/unit_$*_*.dat
	+@$(MAKE) --no-print-directory -k $(foreach unit,$(UNITS),cov-run-$*-$(unit)); runs=$$?; \
	  python3 dv/coverage.py --goal $(COV_GOAL) --out $(COV_ROOT) --build $* --units-only \
	    --expect $(words $(UNITS)) $(COV_DATA); \
	  report=$$?; $(call cov_verdict,coverage-units-$*)

coverage-report:
	@python3 dv/coverage.py --goal $(COV_GOAL) --out $(COV_ROOT) $(COV_DATA)
