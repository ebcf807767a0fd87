# ============================================================================
# syn.mk : unit synthesis and timing on ASAP7
# ============================================================================
# Included by the Makefile. FLOW_HOME points to OpenROAD-flow-scripts.

SYN_BUILD ?= quote
SYN_UNITS := ut_rxmac ut_parse ut_arb ut_dec ut_book ut_trg ut_risk ut_sched ut_txb ut_host ut_time \
             ut_host_rx ut_host_tx
SYN_WORK  := $(CURDIR)/build/syn
SYN_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(SYN_WORK) UT_BUILD=$(SYN_BUILD)
SYN_SUMMARY := $(SYN_WORK)/$(SYN_BUILD)_summary.txt

.PHONY: synth $(addprefix synth-,$(SYN_UNITS))

# ----------------------------------------------------------------------------
# All units
# ----------------------------------------------------------------------------
synth: $(addprefix synth-,$(SYN_UNITS))
	@printf "%-10s %7s %6s %4s %8s %10s %8s  %s\n" unit cells flops rams "WS(ps)" "TNS(ps)" "R2R(ps)" "worst path" > $(SYN_SUMMARY)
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
