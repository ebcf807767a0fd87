# ============================================================================
# Makefile : lint, test, elab and model targets
# ============================================================================

VARIANT    ?= quote
VARIANTS   := quote spread
BUILD_ROOT ?= build
BUILD      := $(BUILD_ROOT)/$(VARIANT)
SEED     ?= 1
VSUFFIX  := $(if $(filter spread,$(VARIANT)),-spread)

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

UNITS := wrap rxmac parse arb dec book trg risk sched txb time host hostrx

# waivers: the shared include files define more records than one module uses
LINT_WAIVERS := -Wno-UNUSEDPARAM

VFLAGS := --binary --assert --timing -j 2 --x-assign unique --x-initial unique \
          -Wno-fatal -Wno-UNUSEDPARAM -Wno-DECLFILENAME

.PHONY: all lint test elab model mutants clean test-top-spread test-units-spread $(addprefix test-,$(UNITS)) \
        $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(VARIANTS))

$(addprefix lint-,$(VARIANTS)): lint-%:
	@mkdir -p $(BUILD_ROOT)/$*
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/$*.f --top-module ut_top \
	  > $(BUILD_ROOT)/$*/lint.log 2>&1 \
	  && echo "PASS lint-verilator-$*" || { cat $(BUILD_ROOT)/$*/lint.log; echo "FAIL lint-verilator-$*"; exit 1; }
	@$(SLANG) -q -f rtl/$*.f --top ut_top > $(BUILD_ROOT)/$*/slang.log 2>&1 \
	  && echo "PASS lint-slang-$*" || { cat $(BUILD_ROOT)/$*/slang.log; echo "FAIL lint-slang-$*"; exit 1; }

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(VARIANTS))

ELAB_SCRIPT = read_slang -f rtl/$*.f --top ut_top; hierarchy -check -top ut_top; proc; \
  opt_clean; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

$(addprefix elab-,$(VARIANTS)): elab-%:
	@mkdir -p $(BUILD_ROOT)/$*
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_ROOT)/$*/elab.log -p '$(ELAB_SCRIPT)' > /dev/null 2>&1 \
	  && echo "PASS elab-$*" || { grep -iE "error|warning|problem" $(BUILD_ROOT)/$*/elab.log | head -20; echo "FAIL elab-$*"; exit 1; }

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: $(addprefix test-,$(UNITS)) test-units-spread test-top test-top-spread

# spread unit tests and top level, from the same make run
test-units-spread:
	@$(MAKE) --no-print-directory VARIANT=spread $(addprefix test-,$(UNITS))

test-top-spread:
	@$(MAKE) --no-print-directory VARIANT=spread test-top

define unit_rule
$(BUILD_ROOT)/unit/$(VARIANT)/$(1)/Vtb_$(1): $$(wildcard rtl/*.v rtl/include/*.vh rtl/include/$(VARIANT)/*.vh dv/unit/$(1)/* dv/checkers/*.sv)
	@mkdir -p $(BUILD_ROOT)/unit/$(VARIANT)/$(1)
	@$$(VERILATOR) $$(VFLAGS) -f rtl/$(VARIANT).f $$(wildcard dv/checkers/*.sv) \
	  $$(if $$(wildcard dv/unit/$(1)/files.f),-f dv/unit/$(1)/files.f) dv/unit/$(1)/tb_$(1).sv \
	  --top-module tb_$(1) -Mdir $(BUILD_ROOT)/unit/$(VARIANT)/$(1) > $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/build.log; echo "FAIL test-$(1)$(VSUFFIX): build"; exit 1; }

test-$(1): $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/Vtb_$(1)
	@timeout 600 $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/Vtb_$(1) +verilator+rand+reset+2 +verilator+seed+$$(SEED) \
	  > $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/run.log 2>&1 \
	  && grep -q "^PASS tb_$(1)" $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/run.log \
	  && echo "PASS test-$(1)$(VSUFFIX)" || { tail -20 $(BUILD_ROOT)/unit/$(VARIANT)/$(1)/run.log; echo "FAIL test-$(1)$(VSUFFIX)"; exit 1; }
endef

$(foreach unit,$(UNITS),$(eval $(call unit_rule,$(unit))))

-include dv/sim.mk
-include dv/cov.mk
-include dv/formal/formal.mk
-include syn/syn.mk

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each on a copy of the RTL
# ----------------------------------------------------------------------------
mutants:
	@python3 dv/mutants/mutants.py run

# ----------------------------------------------------------------------------
# Murphi models, outside CI
# ----------------------------------------------------------------------------
model:
	@dv/murphi/run.sh

clean:
	rm -rf build
