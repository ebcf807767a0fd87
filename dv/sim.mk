# ============================================================================
# sim.mk : top-level harness build and tests
# ============================================================================
# Included by the Makefile, which sets VARIANT, VARIANTS and BUILD_ROOT. Every
# rule below exists for both builds, so that one make orders all the work.

SIM_SOURCES  := $(wildcard dv/harness/*.cpp) $(wildcard dv/model/*.cpp)
SIM_CHECKERS := $(wildcard dv/checkers/*.sv)
SIM_KNOWN    := dv/tests/known_issues.txt
# The harness stops a hung run by its cycle watchdog. The wall-clock limit
# only guards the machine, so it leaves room for a loaded CI run.
SIM_TIMEOUT  ?= 1200
PERF_TIMEOUT ?= 7200

SIM_VFLAGS   := --cc --exe --assert --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-lint -Wno-style
# Lines, branches and cover groups, as in the unit benches. Toggle points
# would add about 60 % to the C++ of the design.
SIM_COV_VFLAGS := --coverage-line --coverage-user
# The verilated design is built at -O1, which takes less than half the
# compile time of -O2. The tests run up to 40 % longer (line_rate), which
# costs less than the build saves. The harness, the model and the runtime
# library keep -O2.
SIM_OPT      ?= -O2
SIM_RTL_OPT  ?= -O1
SIM_OBJECTS  := $(notdir $(SIM_SOURCES:.cpp=.o))
SIM_MAKEARGS  = OPT_FAST=$(SIM_RTL_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(SIM_OPT) \
                --eval '$(SIM_OBJECTS): override OPT_FAST = $(SIM_OPT)'

# Tests that ran longest in the last measured run start first.
SIM_FIRST    := line_rate ab_random s3_equal_share isolation_mixed reaction_sweep ring_session_random \
                fair_share weighted_share

sim_list = dv/tests/cases/$(1)
SIM_LIST_quote       := tests.txt
SIM_LIST_spread      := tests_spread.txt
SIM_PERF_LIST_quote  := tests_perf.txt
SIM_PERF_LIST_spread := tests_perf_spread.txt
sim_cases = $(BUILD_ROOT)/$(notdir $(1))/cases
sim_names = $(shell awk '!/^ *\#/ && NF { print $$1 }' $(call sim_list,$(1)) 2> /dev/null)
sim_order = $(foreach name,$(SIM_FIRST),$(filter $(name),$(1))) $(filter-out $(SIM_FIRST),$(1))

.PHONY: test-top perf $(addprefix test-top-,$(VARIANTS)) $(addprefix sim-objects-,$(VARIANTS))

test-top: test-top-$(VARIANT)

# ----------------------------------------------------------------------------
# Harness of one build
# ----------------------------------------------------------------------------
# The design is verilated only when the RTL or a checker changes, so that a
# harness change recompiles the harness alone. The generated makefile tracks
# the harness objects and headers itself, so it is always consulted.
# Arguments: build, build folder, extra Verilator options, checkers.
define sim_build
$(2)/ut_params.h: rtl/include/$(1)/ut_build.vh
	@mkdir -p $(2)
	@sed -n 's/^ *localparam *\([A-Z0-9_]*\) *= *\([0-9]*\);.*/constexpr long long \1 = \2;/p' $$< > $$@

$(2)/obj_top/Vut_top.mk: dv/sim.mk $(4) $$(shell sed -n 's/^\(rtl\/[^ ]*\.v\)$$$$/\1/p' rtl/$(1).f) rtl/$(1).f
	@mkdir -p $(2)/obj_top
	@start=$$(now); \
	  $(VERILATOR) $(SIM_VFLAGS) $(3) -f rtl/$(1).f $(4) \
	  --top-module ut_top -Mdir $(2)/obj_top -o $$(abspath $(2))/ut_sim \
	  -CFLAGS "-std=c++17 -I$$(abspath $(2)) -I$$(abspath dv/model) -I$$(abspath dv/harness) -I$$(abspath sw)" \
	  -LDFLAGS -lz $$(abspath $(SIM_SOURCES)) > $(2)/verilate.log 2>&1 \
	  || { tail -40 $(2)/verilate.log; echo "FAIL harness-$(1): verilate"; exit 1; }; \
	  $$(call log_job,verilate $(2)/obj_top)

$(2)/ut_sim: $(2)/obj_top/Vut_top.mk $(2)/ut_params.h $(2)/std.cfg sim-objects-$(1)
	+@start=$$(now); \
	  $$(MAKE) -s -C $(2)/obj_top -f Vut_top.mk $$(SIM_MAKEARGS) > $(2)/build.log 2>&1 \
	  || { tail -40 $(2)/build.log; echo "FAIL harness-$(1): build"; exit 1; }; \
	  $$(call log_job,build $(2)/ut_sim)

# The long runs' cases take most of the generation time, so they are written
# only when a long run asks for them.
$(2)/cases/.done: $(wildcard dv/tests/cases/*.py) $(call sim_list,$(SIM_LIST_$(1)))
	@mkdir -p $(2)
	@start=$$(now); \
	  python3 dv/tests/cases/cases.py --variant $(1) --out $(2)/cases std $$(call sim_names,$(SIM_LIST_$(1))) \
	  > $(2)/cases.log 2>&1 \
	  || { tail -20 $(2)/cases.log; echo "FAIL cases-$(1)"; exit 1; }; \
	  $$(call log_job,cases $(1))
	@touch $$@

$(2)/cases/.perf: $(wildcard dv/tests/cases/*.py) $(call sim_list,$(SIM_PERF_LIST_$(1)))
	@mkdir -p $(2)
	@start=$$(now); \
	  python3 dv/tests/cases/cases.py --variant $(1) --out $(2)/cases $$(call sim_names,$(SIM_PERF_LIST_$(1))) \
	  > $(2)/cases-perf.log 2>&1 \
	  || { tail -20 $(2)/cases-perf.log; echo "FAIL cases-perf-$(1)"; exit 1; }; \
	  $$(call log_job,cases perf-$(1))
	@touch $$@

$(2)/std.cfg: $(call sim_cases,$(2))/.done
	@mkdir -p $(2)
	@cp $(call sim_cases,$(2))/std.cfg $$@
endef

$(foreach variant,$(VARIANTS),\
  $(eval $(call sim_build,$(variant),$(BUILD_ROOT)/$(variant),$(SIM_COV_VFLAGS),$(SIM_CHECKERS))))

# ----------------------------------------------------------------------------
# Top-level tests of one list
# ----------------------------------------------------------------------------
# Each test is a job of its own: `ut_sim --name NAME --config NAME.cfg ARGS`.
# A failing test listed in the known issues still runs and prints KNOWN.
# Arguments: suite name, build folder, test list, time-out, coverage data
# folder, stamp of the cases when not the normal one.
define sim_suite
$(1)_NAMES := $$(call sim_order,$$(call sim_names,$(3)))

$$(addprefix top-$(1)-,$$($(1)_NAMES)): top-$(1)-%: $(2)/ut_sim $(call sim_cases,$(2))/$(or $(6),.done)
	@mkdir -p $(2)/logs-$(1) $(5)
	@$(if $(5),rm -f $(5)/top_$(1)_$$*.dat; )start=$$(now); \
	  args=$$$$(awk -v name=$$* '$$$$1 == name { $$$$1 = ""; print; exit }' $(call sim_list,$(3))); \
	  timeout $(4) $(2)/ut_sim --name $$* --config $(call sim_cases,$(2))/$$*.cfg $$$$args $(if $(5),--coverage-out $(5)/top_$(1)_$$*.dat) \
	    > $(2)/logs-$(1)/$$*.log 2>&1; \
	  echo $$$$? > $(2)/logs-$(1)/$$*.rc; \
	  $$(call log_job,top $(1)/$$*)

test-top-$(1): $$(addprefix top-$(1)-,$$($(1)_NAMES))
	@[ -f $(call sim_list,$(3)) ] || { echo "FAIL test-top-$(1): no list $(call sim_list,$(3))"; exit 1; }
	@failed=0; reaction=0; \
	for name in $$($(1)_NAMES); do \
	  rc=$$$$(cat $(2)/logs-$(1)/$$$$name.rc 2>/dev/null || echo 1); \
	  r=$$$$(sed -n 's/^reaction max \([0-9]*\) cycles$$$$/\1/p' $(2)/logs-$(1)/$$$$name.log | head -1); \
	  if [ -n "$$$$r" ] && [ "$$$$r" -gt "$$$$reaction" ]; then reaction=$$$$r; fi; \
	  if [ "$$$$rc" = 0 ]; then \
	    if grep -q "^$$$$name\b" $(SIM_KNOWN) 2>/dev/null; then echo "PASS $$$$name (still in $(SIM_KNOWN))"; \
	    else echo "PASS $$$$name"; fi; \
	  else \
	    reason=$$$$(sed -n "s/^FAIL $$$$name: //p" $(2)/logs-$(1)/$$$$name.log | head -1); \
	    [ "$$$$rc" != 124 ] || reason="time-out after $(4) s"; \
	    [ -n "$$$$reason" ] || reason="exit code $$$$rc, see $(2)/logs-$(1)/$$$$name.log"; \
	    if grep -q "^$$$$name\b" $(SIM_KNOWN) 2>/dev/null; then echo "KNOWN $$$$name"; \
	    else echo "FAIL $$$$name: $$$$reason"; failed=$$$$((failed + 1)); fi; \
	  fi; \
	done; \
	echo "reaction max $$$$reaction cycles ($(1))"; \
	[ $$$$failed = 0 ]
.PHONY: test-top-$(1) $$(addprefix top-$(1)-,$$($(1)_NAMES))
endef

$(eval $(call sim_suite,quote,$(BUILD_ROOT)/quote,tests.txt,$(SIM_TIMEOUT),$(COV_DATA)))
$(eval $(call sim_suite,spread,$(BUILD_ROOT)/spread,tests_spread.txt,$(SIM_TIMEOUT),$(COV_DATA)))

# ----------------------------------------------------------------------------
# Long runs, outside CI
# ----------------------------------------------------------------------------
# Full-length versions of the fair-sharing and line-rate tests.
$(eval $(call sim_suite,perf-quote,$(BUILD_ROOT)/quote,tests_perf.txt,$(PERF_TIMEOUT),,.perf))
$(eval $(call sim_suite,perf-spread,$(BUILD_ROOT)/spread,tests_perf_spread.txt,$(PERF_TIMEOUT),,.perf))

perf: test-top-perf-quote test-top-perf-spread
