# ============================================================================
# syn.mk : unit synthesis, timing and layout on ASAP7
# ============================================================================
# Included by the Makefile. FLOW_HOME points to OpenROAD-flow-scripts.

SYN_BUILD ?= quote
SYN_RTL   ?= $(CURDIR)/rtl
SYN_UNITS := ut_rxmac ut_parse ut_arb ut_dec ut_book ut_trg ut_risk ut_sched ut_txb ut_host ut_time \
             ut_host_rx ut_host_tx
SYN_WORK  ?= $(CURDIR)/build/syn
SYN_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(SYN_WORK) UT_BUILD=$(SYN_BUILD) UT_RTL=$(SYN_RTL)
SYN_SUMMARY := $(SYN_WORK)/$(SYN_BUILD)_summary.txt

PNR_WORK  ?= $(CURDIR)/build/pnr
PNR_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(PNR_WORK) UT_BUILD=$(VARIANT) UT_RTL=$(SYN_RTL) UT_RAM_MACROS=1 \
             NUM_CORES=$(or $(NUM_CORES),2)

.PHONY: synth synth-links pnr $(addprefix synth-,$(SYN_UNITS))

# ----------------------------------------------------------------------------
# All units
# ----------------------------------------------------------------------------
synth: $(addprefix synth-,$(SYN_UNITS))
	@$(MAKE) --no-print-directory synth-links
	@printf "%-10s %7s %6s %4s %10s %8s %10s %8s  %s\n" unit cells flops rams "area(um2)" "WS(ps)" "TNS(ps)" "R2R(ps)" "worst path" > $(SYN_SUMMARY)
	@cat $(foreach unit,$(SYN_UNITS),$(SYN_WORK)/reports/asap7/$(unit)/$(SYN_BUILD)/synth_timing_WC.txt) >> $(SYN_SUMMARY)
	@cat $(SYN_SUMMARY)

# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYN_WORK)/logs
	@$(SYN_FLOW) UNIT=$* $(SYN_WORK)/results/asap7/$*/$(SYN_BUILD)/1_2_yosys.v \
	  > $(SYN_WORK)/logs/$*_$(SYN_BUILD)_synth.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/logs/$*_$(SYN_BUILD)_synth.log; echo "FAIL synth-$*"; exit 1; }
	@$(SYN_FLOW) UNIT=$* OPENROAD_CMD="sta -exit" RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=1_3_sta run \
	  > $(SYN_WORK)/logs/$*_$(SYN_BUILD)_sta.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/logs/$*_$(SYN_BUILD)_sta.log; echo "FAIL sta-$*"; exit 1; }
	@echo "DONE synth-$*"

# ----------------------------------------------------------------------------
# Connections between units
# ----------------------------------------------------------------------------
# ut_top is elaborated with its hierarchy kept, so every unit input can be
# traced to its driver. Inputs not driven by a flop are timed from the port
# slack of the unit runs above.
SYN_LINKS = read_slang -f rtl/$(SYN_BUILD).f --top ut_top --keep-hierarchy; hierarchy -top ut_top; \
  proc; opt_clean; attrmap -remove src; write_json $(SYN_WORK)/links_$(SYN_BUILD).json

synth-links:
	@mkdir -p $(SYN_WORK)/logs
	@cd $(SYN_RTL)/.. && TMPDIR=/tmp $(YOSYS) -q -l $(SYN_WORK)/logs/links_$(SYN_BUILD).log \
	  -p '$(SYN_LINKS)' > /dev/null 2>&1 \
	  || { tail -20 $(SYN_WORK)/logs/links_$(SYN_BUILD).log; echo "FAIL synth-links"; exit 1; }
	@python3 syn/unit_links.py $(SYN_WORK)/links_$(SYN_BUILD).json $(SYN_BUILD) \
	  $(SYN_WORK)/reports syn/unit_links.tsv > $(SYN_WORK)/$(SYN_BUILD)_links.txt; \
	  status=$$?; cat $(SYN_WORK)/$(SYN_BUILD)_links.txt; exit $$status

# ----------------------------------------------------------------------------
# Layout of one unit
# ----------------------------------------------------------------------------
pnr:
	@test -n "$(UNIT)" || { echo "FAIL pnr: UNIT is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)/logs
	@$(PNR_FLOW) UNIT=$(UNIT) finish > $(PNR_WORK)/logs/$(UNIT)_$(VARIANT)_pnr.log 2>&1 \
	  || { tail -30 $(PNR_WORK)/logs/$(UNIT)_$(VARIANT)_pnr.log; echo "FAIL pnr-$(UNIT)-$(VARIANT)"; exit 1; }
	@python3 syn/pnr_report.py $(PNR_WORK) $(UNIT) $(VARIANT)
