# ============================================================================
# Makefile : lint, test, coverage, elab, mutant and model targets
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

# longest unit bench builds first, so that they start first under -j
UNITS := host trg txb risk arb dec sched parse book rxmac hostrx time wrap

# waivers: the shared include files define more records than one module uses
LINT_WAIVERS := -Wno-UNUSEDPARAM

# Unit benches run for seconds, so their C++ is built for compile time. The
# build runs as a sub-make on the jobserver of the calling make.
VFLAGS := --cc --exe --main --timing --assert --x-assign unique --x-initial unique \
          --output-groups 4 -Wno-fatal -Wno-UNUSEDPARAM -Wno-DECLFILENAME
# The scheduler bench runs for minutes at -O0, as does each of its mutants, so
# it keeps -O1.
UNIT_OPT       ?= -O0
# A bench stops a hung run by its own cycle watchdog. The wall-clock limit
# only guards the machine, so it leaves room for a loaded CI run.
UNIT_TIMEOUT   ?= 1800
UNIT_OPT_sched ?= -O1
unit_makeargs   = OPT_FAST=$(or $(UNIT_OPT_$(1)),$(UNIT_OPT)) OPT_SLOW=-O0 OPT_GLOBAL=-O1

# C++ object cache, shared by every bench, the harness and the mutant copies
OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
CCACHE_DIR ?= $(abspath $(BUILD_ROOT))/ccache
export OBJCACHE CCACHE_DIR

# Build and run times, one line per job: kind, name, wall and CPU seconds.
# The CPU figure is the user and system time of the recipe shell's finished
# children (cutime and cstime of its stat), which the machine's load does not
# inflate. A recipe that logs its time keeps its commands in one shell.
TIMES    = $(BUILD_ROOT)/times.log
CLK_TCK := $(shell getconf CLK_TCK)
now      = $$(date +%s)
cpu_time = $$(awk '{ printf "%.1f", ($$16 + $$17) / $(CLK_TCK) }' /proc/$$$$/stat)
log_job  = echo "$(1) $$(( $(now) - start )) s $(cpu_time) cpu" >> $(TIMES)

.PHONY: all lint test elab model mutants mutants-check clean test-top-spread test-units-spread \
        $(addprefix test-,$(UNITS)) $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(VARIANTS))

$(addprefix lint-,$(VARIANTS)): lint-%:
	@mkdir -p $(BUILD_ROOT)/$*
	@start=$(now); status=0; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/$*.f --top-module ut_top \
	    > $(BUILD_ROOT)/$*/lint.log 2>&1 \
	    && echo "PASS lint-verilator-$*" \
	    || { cat $(BUILD_ROOT)/$*/lint.log; echo "FAIL lint-verilator-$*"; status=1; }; \
	  $(SLANG) -q -f rtl/$*.f --top ut_top > $(BUILD_ROOT)/$*/slang.log 2>&1 \
	    && echo "PASS lint-slang-$*" \
	    || { cat $(BUILD_ROOT)/$*/slang.log; echo "FAIL lint-slang-$*"; status=1; }; \
	  $(call log_job,lint $*); \
	  exit $$status

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(VARIANTS))

ELAB_SCRIPT = read_slang -f rtl/$*.f --top ut_top; hierarchy -check -top ut_top; proc; \
  opt_clean; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

$(addprefix elab-,$(VARIANTS)): elab-%:
	@mkdir -p $(BUILD_ROOT)/$*
	@start=$(now); \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_ROOT)/$*/elab.log -p '$(ELAB_SCRIPT)' > /dev/null 2>&1; status=$$?; \
	  $(call log_job,elab $*); \
	  [ $$status = 0 ] && echo "PASS elab-$*" \
	  || { grep -iE "error|warning|problem" $(BUILD_ROOT)/$*/elab.log | head -20; echo "FAIL elab-$*"; exit 1; }

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Every test build collects coverage, so each unit bench and top-level test
# runs once and the coverage check (dv/cov.mk) reads the data of both builds.
# The runs record their exit codes and always succeed, so that the check
# also runs when a test fails. The two host benches and the harnesses take
# longest and are listed first.
COV_ROOT := $(BUILD_ROOT)/cov
COV_DATA := $(COV_ROOT)/data

test: $(BUILD_ROOT)/unit/spread/host/Vtb_host $(BUILD_ROOT)/unit/quote/host/Vtb_host \
      $(BUILD_ROOT)/spread/ut_sim $(BUILD_ROOT)/quote/ut_sim \
      test-top-quote test-top-spread unit-tests-quote unit-tests-spread coverage-check

test-units-spread: unit-tests-spread

# The cover checkers hold no assertion, and the mutant copies build them too.
UNIT_CHECKERS := $(wildcard dv/checkers/*.sv)

# The benches keep every module a class of its own, so that a mutant copy of
# a bench compiles again only the output groups that hold the changed module
# and takes the testbench's objects from the object cache. The copies use
# these options too, coverage included, for the same reason. Toggle points
# carry no goal and are left out, because they slowed each mutant by more
# than half.
UNIT_TEST_VFLAGS := -fno-inline --coverage-line --coverage-user

# Arguments: build, unit.
define unit_rule
$(BUILD_ROOT)/unit/$(1)/$(2)/Vtb_$(2): $$(wildcard rtl/*.v rtl/include/*.vh rtl/include/$(1)/*.vh dv/unit/$(2)/* sw/*.h) $(UNIT_CHECKERS)
	@mkdir -p $(BUILD_ROOT)/unit/$(1)/$(2)
	+@start=$$(now); \
	  { $$(VERILATOR) $$(VFLAGS) $$(UNIT_TEST_VFLAGS) -f rtl/$(1).f $(UNIT_CHECKERS) \
	    $$(if $$(wildcard dv/unit/$(2)/files.f),-f dv/unit/$(2)/files.f) dv/unit/$(2)/tb_$(2).sv \
	    --top-module tb_$(2) -Mdir $(BUILD_ROOT)/unit/$(1)/$(2) \
	    && $$(MAKE) -s -C $(BUILD_ROOT)/unit/$(1)/$(2) -f Vtb_$(2).mk $$(call unit_makeargs,$(2)) ; } \
	  > $(BUILD_ROOT)/unit/$(1)/$(2)/build.log 2>&1 \
	  || { tail -40 $(BUILD_ROOT)/unit/$(1)/$(2)/build.log; echo "FAIL test-$(2)$(if $(filter spread,$(1)),-spread): build"; exit 1; }; \
	  $$(call log_job,build $(BUILD_ROOT)/unit/$(1)/$(2))

unit-run-$(1)-$(2): $(BUILD_ROOT)/unit/$(1)/$(2)/Vtb_$(2)
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/unit_$(1)_$(2).dat $(BUILD_ROOT)/unit/$(1)/$(2)/run.rc; \
	  start=$$(now); \
	  timeout $(UNIT_TIMEOUT) $(BUILD_ROOT)/unit/$(1)/$(2)/Vtb_$(2) +verilator+rand+reset+2 +verilator+seed+$$(SEED) \
	    +verilator+coverage+file+$(COV_DATA)/unit_$(1)_$(2).dat \
	    > $(BUILD_ROOT)/unit/$(1)/$(2)/run.log 2>&1; \
	  echo $$$$? > $(BUILD_ROOT)/unit/$(1)/$(2)/run.rc; \
	  $$(call log_job,run $(BUILD_ROOT)/unit/$(1)/$(2))

test-run-$(1)-$(2): unit-run-$(1)-$(2)
	@rc=$$$$(cat $(BUILD_ROOT)/unit/$(1)/$(2)/run.rc 2> /dev/null || echo 1); \
	  [ $$$$rc = 0 ] && grep -q "^PASS tb_$(2)" $(BUILD_ROOT)/unit/$(1)/$(2)/run.log \
	  && echo "PASS test-$(2)$(if $(filter spread,$(1)),-spread)" \
	  || { tail -20 $(BUILD_ROOT)/unit/$(1)/$(2)/run.log; \
	       echo "FAIL test-$(2)$(if $(filter spread,$(1)),-spread)$$$$([ $$$$rc != 124 ] || echo ": time-out after $(UNIT_TIMEOUT) s")"; \
	       exit 1; }
.PHONY: unit-run-$(1)-$(2) test-run-$(1)-$(2)
endef

$(foreach variant,$(VARIANTS),$(foreach unit,$(UNITS),$(eval $(call unit_rule,$(variant),$(unit)))))

$(foreach unit,$(UNITS),$(eval test-$(unit): test-run-$(VARIANT)-$(unit)))

$(foreach variant,$(VARIANTS),$(eval unit-tests-$(variant): $(foreach unit,$(UNITS),test-run-$(variant)-$(unit))))
.PHONY: unit-tests-quote unit-tests-spread

-include dv/sim.mk
-include dv/cov.mk
-include dv/formal/formal.mk
-include syn/syn.mk

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each on a copy of the RTL
# ----------------------------------------------------------------------------
# Each mutant is a job of its own after its unit's bench, and takes the
# runtime objects of that bench from the object cache. The planted faults
# run and are reported with the drawn rows.
MUTANT_TABLE  := dv/mutants/mutants.tsv
PLANTED_TABLE := dv/mutants/planted.tsv
MUTANT_ROWS   := $(shell awk -F'\t' '!/^\#/ && NF >= 5 { sub("^test-", "", $$5); print $$1 ":" $$5 }' \
                   $(MUTANT_TABLE) $(PLANTED_TABLE))
MUTANT_IDS   := $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

mutants: mutants-check $(addprefix mutant-,$(MUTANT_IDS))
	@python3 dv/mutants/mutants.py report $(BUILD_ROOT) $(MUTANT_IDS)

# every row's line is still there, and the survivor lists name table rows
mutants-check:
	@python3 dv/mutants/mutants.py check

# A test named test-UNIT-spread runs against the spread build of the bench.
define mutant_rule
mutant-$(1): $(BUILD_ROOT)/unit/$(if $(filter %-spread,$(2)),spread,quote)/$(patsubst %-spread,%,$(2))/Vtb_$(patsubst %-spread,%,$(2))
	+@start=$$(now); python3 dv/mutants/mutants.py run --build-root $(BUILD_ROOT) $(1) > /dev/null; \
	  $$(call log_job,mutant $(1))
.PHONY: mutant-$(1)
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

# ----------------------------------------------------------------------------
# Murphi models, outside CI
# ----------------------------------------------------------------------------
model:
	@dv/murphi/run.sh

clean:
	rm -rf $(BUILD_ROOT)
