# ============================================================================
# sim.mk : top-level harness build and tests
# ============================================================================
# Included by the Makefile, which sets VARIANT and BUILD.

SIM_OBJ      := $(BUILD)/obj_top
SIM_CASES    := $(BUILD)/cases
SIM_LOGS     := $(BUILD)/logs
SIM_SOURCES  := $(wildcard dv/harness/*.cpp) $(wildcard dv/model/*.cpp)
SIM_HEADERS  := $(wildcard dv/harness/*.h) $(wildcard dv/model/*.h)
SIM_CHECKERS := $(wildcard dv/checkers/*.sv)
SIM_RTL      := $(shell sed -n 's/^\(rtl\/[^ ]*\.v\)$$/\1/p' rtl/$(VARIANT).f 2>/dev/null)
SIM_LIST     := dv/tests/cases/$(if $(filter spread,$(VARIANT)),tests_spread.txt,tests.txt)
SIM_KNOWN    := dv/tests/known_issues.txt
SIM_CFLAGS   := -std=c++17 -O2 -I$(abspath $(BUILD)) -I$(abspath dv/model) -I$(abspath dv/harness)

# ----------------------------------------------------------------------------
# Build counts for the model
# ----------------------------------------------------------------------------
$(BUILD)/ut_params.h: rtl/include/$(VARIANT)/ut_build.vh
	@mkdir -p $(BUILD)
	sed -n 's/^ *localparam *\([A-Z0-9_]*\) *= *\([0-9]*\);.*/constexpr long long \1 = \2;/p' $< > $@

# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------
# The design is verilated only when the RTL or a checker changes, so that a
# harness change recompiles the harness alone.
$(SIM_OBJ)/Vut_top.mk: $(SIM_CHECKERS) $(SIM_RTL) rtl/$(VARIANT).f
	@mkdir -p $(SIM_OBJ)
	verilator --cc --exe --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  +incdir+rtl/include +incdir+rtl/include/$(VARIANT) -f rtl/$(VARIANT).f $(SIM_CHECKERS) \
	  --top-module ut_top -Mdir $(SIM_OBJ) -o $(abspath $(BUILD))/ut_sim \
	  -CFLAGS "$(SIM_CFLAGS)" -LDFLAGS -lz $(abspath $(SIM_SOURCES))

# The generated makefile tracks the harness objects and headers itself, so it
# is always consulted.
.PHONY: sim-objects
$(BUILD)/ut_sim: $(SIM_OBJ)/Vut_top.mk $(BUILD)/ut_params.h $(BUILD)/std.cfg sim-objects
	$(MAKE) -C $(SIM_OBJ) -f Vut_top.mk -j 2

# ----------------------------------------------------------------------------
# Test scripts and pcaps
# ----------------------------------------------------------------------------
$(SIM_CASES)/.done: $(wildcard dv/tests/cases/*.py)
	python3 dv/tests/cases/cases.py --variant $(VARIANT) --out $(SIM_CASES)
	touch $@

$(BUILD)/std.cfg: $(SIM_CASES)/.done
	cp $(SIM_CASES)/std.cfg $@

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------
# Each test runs as `ut_sim --name NAME --config NAME.cfg ARGS`, two at a time.
# A failing test listed in the known issues still runs and prints KNOWN.
.PHONY: test-top
test-top: $(BUILD)/ut_sim $(SIM_CASES)/.done
	@mkdir -p $(SIM_LOGS)
	@rm -f $(SIM_LOGS)/*.rc
	@grep -v '^ *#' $(SIM_LIST) | grep -v '^ *$$' | \
	  xargs -P 2 -L 1 sh -c 'timeout 600 $(BUILD)/ut_sim --name $$0 --config $(SIM_CASES)/$$0.cfg "$$@" \
	    > $(SIM_LOGS)/$$0.log 2>&1; echo $$? > $(SIM_LOGS)/$$0.rc'
	@failed=0; reaction=0; \
	for name in $$(grep -v '^ *#' $(SIM_LIST) | awk 'NF { print $$1 }'); do \
	  rc=$$(cat $(SIM_LOGS)/$$name.rc 2>/dev/null || echo 1); \
	  r=$$(sed -n 's/^reaction max \([0-9]*\) cycles$$/\1/p' $(SIM_LOGS)/$$name.log | head -1); \
	  if [ -n "$$r" ] && [ "$$r" -gt "$$reaction" ]; then reaction=$$r; fi; \
	  if [ "$$rc" = 0 ]; then \
	    if [ -f $(SIM_KNOWN) ] && grep -q "^$$name\b" $(SIM_KNOWN); then echo "PASS $$name (still in $(SIM_KNOWN))"; \
	    else echo "PASS $$name"; fi; \
	  else \
	    reason=$$(sed -n "s/^FAIL $$name: //p" $(SIM_LOGS)/$$name.log | head -1); \
	    [ -n "$$reason" ] || reason="exit code $$rc, see $(SIM_LOGS)/$$name.log"; \
	    if [ -f $(SIM_KNOWN) ] && grep -q "^$$name\b" $(SIM_KNOWN); then echo "KNOWN $$name"; \
	    else echo "FAIL $$name: $$reason"; failed=$$((failed + 1)); fi; \
	  fi; \
	done; \
	echo "reaction max $$reaction cycles"; \
	[ $$failed = 0 ]
