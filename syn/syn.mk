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

.PHONY: synth synth-links pnr netlist-x netlist-top $(addprefix synth-,$(SYN_UNITS))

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
# Netlists from X through reset
# ----------------------------------------------------------------------------
# Every unit netlist of both builds, from the synthesis runs above, is
# simulated in Icarus with the platform's cell models. RAM boxes take the
# wrappers' RTL.
GL_WORK   ?= $(CURDIR)/build/gl
GL_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_BUILDS := quote spread
GL_CHECK   = python3 syn/netlist_x.py --unit $(2) --build $(1) \
             --netlist $(SYN_WORK)/results/asap7/$(2)/$(1)/1_2_yosys.v \
             --boxes $(SYN_WORK)/objects/asap7/$(2)/$(1)/ram_boxes.v \
             --controls syn/netlist_x.tsv --cells $(GL_CELLS) --rtl $(SYN_RTL) \
             --work $(GL_WORK)/$(1)/$(2)

netlist-x:
	@mkdir -p $(GL_WORK)
	@for build in $(GL_BUILDS); do \
	  for unit in $(SYN_UNITS); do \
	    $(call GL_CHECK,$$build,$$unit); \
	  done; \
	done 2>&1 | tee $(GL_WORK)/netlist_x.txt; \
	  passed=$$(grep -c '^PASS' $(GL_WORK)/netlist_x.txt); \
	  expected=$$(( $(words $(GL_BUILDS)) * $(words $(SYN_UNITS)) )); \
	  [ "$$passed" = "$$expected" ] || { echo "FAIL netlist-x: $$passed of $$expected netlists pass"; exit 1; }; \
	  echo "PASS netlist-x: $$passed netlists"

$(foreach build,$(GL_BUILDS),$(addprefix netlist-x-$(build)-,$(SYN_UNITS))): netlist-x-%:
	@mkdir -p $(GL_WORK)
	@build=$$(echo $* | cut -d- -f1); unit=$$(echo $* | cut -d- -f2-); \
	  $(call GL_CHECK,$$build,$$unit)

# ----------------------------------------------------------------------------
# One top-level test on unit netlists
# ----------------------------------------------------------------------------
# The harness is built with the units in GL_TOP_UNITS as their netlists and
# the rest as RTL, without the bound checkers, which look inside the RTL. An
# instance whose parameters differ from the synthesized ones keeps its RTL,
# so only the first order port's ut_txb runs as a netlist. The run fails when
# a listed unit has no instance on its netlist, and width warnings stay on to
# catch a port that differs between netlist and RTL. SYN_WORK_<unit> takes
# one unit's netlist from another synthesis folder.
#
# The default list holds the units whose C++ builds here in reasonable time.
# The other quote units pass in runs of their own: ut_arb, ut_book, ut_risk,
# ut_sched and ut_txb together (6.5 GB to verilate), then ut_trg and ut_host
# one at a time (5 GB each), for example GL_TOP_UNITS=ut_trg.
GL_TOP_BUILD ?= quote
GL_TOP_UNITS ?= ut_rxmac ut_parse ut_dec ut_time ut_host_rx ut_host_tx
GL_TOP_TEST  ?= main_b
GL_TOP_LIST   = dv/tests/cases/$(if $(filter spread,$(GL_TOP_BUILD)),tests_spread.txt,tests.txt)
GL_TOP        = $(GL_WORK)/top-$(GL_TOP_BUILD)
GL_TIMEOUT   ?= 7200
GL_JOBS      ?= 2
GL_MAKEARGS   = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

netlist-top:
	@mkdir -p $(GL_TOP)
	@python3 syn/netlist_top.py --build $(GL_TOP_BUILD) --units "$(GL_TOP_UNITS)" \
	  --syn-work $(SYN_WORK) $(foreach unit,$(GL_TOP_UNITS),$(if $(SYN_WORK_$(unit)),--unit-work $(unit)=$(SYN_WORK_$(unit)))) \
	  --config syn/config.mk --rtl $(SYN_RTL) --liberty $(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  --yosys $(YOSYS) --out $(GL_TOP)
	@sed -n 's/^ *localparam *\([A-Z0-9_]*\) *= *\([0-9]*\);.*/constexpr long long \1 = \2;/p' \
	  $(SYN_RTL)/include/$(GL_TOP_BUILD)/ut_build.vh > $(GL_TOP)/ut_params.h
	@start=$$(date +%s); \
	  $(VERILATOR) $(SIM_VFLAGS) -Wwarn-WIDTHTRUNC -Wwarn-WIDTHEXPAND -f $(GL_TOP)/gl.f \
	  --top-module ut_top -Mdir $(GL_TOP)/obj_top -o $(abspath $(GL_TOP))/ut_sim \
	  -CFLAGS "-std=c++17 -I$(abspath $(GL_TOP)) -I$(abspath dv/model) -I$(abspath dv/harness) -I$(abspath sw)" \
	  -LDFLAGS -lz $(abspath $(SIM_SOURCES)) > $(GL_TOP)/verilate.log 2>&1 \
	  || { tail -30 $(GL_TOP)/verilate.log; echo "FAIL netlist-top: verilate"; exit 1; }; \
	  ! grep -A3 "^%Warning-WIDTH.*_select\.v" $(GL_TOP)/verilate.log \
	  || { echo "FAIL netlist-top: port width differs between netlist and RTL"; exit 1; }; \
	  echo "netlist-top verilated in $$(( $$(date +%s) - start )) s"; \
	  $(MAKE) -s -j$(GL_JOBS) -C $(GL_TOP)/obj_top -f Vut_top.mk $(GL_MAKEARGS) > $(GL_TOP)/build.log 2>&1 \
	  || { tail -30 $(GL_TOP)/build.log; echo "FAIL netlist-top: build"; exit 1; }; \
	  echo "netlist-top harness built in $$(( $$(date +%s) - start )) s"
	@python3 dv/tests/cases/cases.py --variant $(GL_TOP_BUILD) --out $(GL_TOP)/cases \
	  > $(GL_TOP)/cases.log 2>&1 || { tail -20 $(GL_TOP)/cases.log; echo "FAIL netlist-top: cases"; exit 1; }
	@cp $(GL_TOP)/cases/std.cfg $(GL_TOP)/std.cfg
	@args=$$(awk -v name=$(GL_TOP_TEST) '$$1 == name { $$1 = ""; print; exit }' $(GL_TOP_LIST)); \
	  [ -n "$$args" ] || { echo "FAIL netlist-top: no test $(GL_TOP_TEST) in $(GL_TOP_LIST)"; exit 1; }; \
	  start=$$(date +%s); \
	  timeout $(GL_TIMEOUT) $(GL_TOP)/ut_sim --name $(GL_TOP_TEST) --config $(GL_TOP)/cases/$(GL_TOP_TEST).cfg \
	    $$args > $(GL_TOP)/$(GL_TOP_TEST).log 2>&1; rc=$$?; \
	  grep "^netlist-top: " $(GL_TOP)/$(GL_TOP_TEST).log; \
	  tail -5 $(GL_TOP)/$(GL_TOP_TEST).log; \
	  [ $$rc = 0 ] || { echo "FAIL netlist-top $(GL_TOP_BUILD) $(GL_TOP_TEST): exit code $$rc"; exit 1; }; \
	  for unit in $(GL_TOP_UNITS); do \
	    grep -q "^netlist-top: $$unit netlist at " $(GL_TOP)/$(GL_TOP_TEST).log \
	    || { echo "FAIL netlist-top $(GL_TOP_BUILD): no instance of $$unit ran as a netlist"; exit 1; }; \
	  done; \
	  echo "PASS netlist-top $(GL_TOP_BUILD) $(GL_TOP_TEST) in $$(( $$(date +%s) - start )) s:" \
	    "$(GL_TOP_UNITS) as netlists"

# ----------------------------------------------------------------------------
# Layout of one unit
# ----------------------------------------------------------------------------
pnr:
	@test -n "$(UNIT)" || { echo "FAIL pnr: UNIT is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)/logs
	@$(PNR_FLOW) UNIT=$(UNIT) finish > $(PNR_WORK)/logs/$(UNIT)_$(VARIANT)_pnr.log 2>&1 \
	  || { tail -30 $(PNR_WORK)/logs/$(UNIT)_$(VARIANT)_pnr.log; echo "FAIL pnr-$(UNIT)-$(VARIANT)"; exit 1; }
	@python3 syn/pnr_report.py $(PNR_WORK) $(UNIT) $(VARIANT)
