# ============================================================================
# formal.mk : SymbiYosys proofs
# ============================================================================
# Included by the Makefile. FORMAL_RTL names the RTL tree the proofs read, so
# that a proof can run on a copy of a committed tree.

FORMAL_RTL   ?= rtl
FORMAL_BUILD ?= $(BUILD_ROOT)/formal
FORMAL_TIME  ?= 1800

# the two BMC proofs take 3 and 10 minutes, and the limit leaves room for load
FORMAL_TIME_host_firewall ?= 3600
FORMAL_TIME_arb_order     ?= 3600

FORMAL_PROOFS := txb_session host_firewall sched_wait sched_remap arb_order
FORMAL_CI     := txb_session sched_remap

.PHONY: formal formal-ci $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-ci-,$(FORMAL_CI))

# every proof with its reachability covers
formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@start=$(now); \
	  FORMAL_RTL=$(FORMAL_RTL) FORMAL_BUILD=$(FORMAL_BUILD) \
	  FORMAL_TIME=$(or $(FORMAL_TIME_$*),$(FORMAL_TIME)) dv/formal/prove.sh $* prove cover; status=$$?; \
	  $(call log_job,formal $*); \
	  exit $$status

# The CI proofs, without covers. A proof whose full size takes too long under
# load runs a reduced task here and keeps the full one in `make formal`.
# Each proof process is limited in CPU seconds, which the machine's load does
# not stretch, and the wall-clock limit only guards the CI run's 120 minutes.
FORMAL_CI_CPU  ?= 1200
FORMAL_CI_TIME ?= 3600
FORMAL_CI_TASK_txb_session := prove_ci

formal-ci: $(addprefix formal-ci-,$(FORMAL_CI))

$(addprefix formal-ci-,$(FORMAL_CI)): formal-ci-%:
	@start=$(now); \
	  ( ulimit -t $(FORMAL_CI_CPU); \
	    FORMAL_RTL=$(FORMAL_RTL) FORMAL_BUILD=$(FORMAL_BUILD) FORMAL_TIME=$(FORMAL_CI_TIME) \
	    dv/formal/prove.sh $* $(or $(FORMAL_CI_TASK_$*),prove) ); status=$$?; \
	  $(call log_job,formal-ci $*); \
	  exit $$status
