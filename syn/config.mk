# ============================================================================
# config.mk : OpenROAD flow settings for one unit on ASAP7
# ============================================================================
# Passed to the flow as DESIGN_CONFIG. UNIT names the top module, UT_BUILD
# the localparam set (quote or spread) and UT_RTL the folder with the sources
# and file lists.

UNIT     ?= ut_book
UT_BUILD ?= quote
UT_ROOT  := $(abspath $(dir $(DESIGN_CONFIG))..)
UT_RTL   ?= $(UT_ROOT)/rtl

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(UNIT)
export DESIGN_NICKNAME      = $(UNIT)
export FLOW_VARIANT         = $(UT_BUILD)
export VERILOG_FILES        = $(patsubst rtl/%,$(UT_RTL)/%,$(shell grep -v '^+' $(UT_RTL)/$(UT_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(UT_RTL)/include $(UT_RTL)/include/$(UT_BUILD)
export SDC_FILE             = $(UT_ROOT)/syn/ut_unit.sdc

# The layout of one trigger way with its slot RAM has a top of its own.
ifeq ($(UNIT),ut_trg_way_slot)
export VERILOG_FILES       += $(UT_ROOT)/syn/ut_trg_way_slot.v
endif

# A transmit unit on a feed port has no templates, so the first order port is
# the one synthesized.
ifeq ($(UNIT),ut_txb)
export VERILOG_TOP_PARAMS   = PORT $(if $(filter spread,$(UT_BUILD)),4,2)
endif

# ----------------------------------------------------------------------------
# Layouts by part
# ----------------------------------------------------------------------------
# Units past 40,000 cells are laid out one part at a time. Each part takes
# the parameters that its unit gives it in the build named by UT_BUILD. The
# parts without parameters need no setting here: ut_txb_patch, ut_txb_xgmii,
# ut_host_cmd, ut_host_cnt, ut_host_limits, ut_host_evt_regs and ut_host_regs.
# Nor does ut_risk_gate, whose parameters default to the build's.
UT_SPREAD_BUILD = $(filter spread,$(UT_BUILD))

# one line of the A/B arbiter with its elastic buffer (BEAT_W = BT_W + 2 stamps)
ifeq ($(UNIT),ut_arb_line)
export VERILOG_TOP_PARAMS   = BEAT_W 78 DEPTH 1024 ADDR_W 10
endif

# the deficit round robin of one order port
ifeq ($(UNIT),ut_sched_arb)
export VERILOG_TOP_PARAMS   = N $(if $(UT_SPREAD_BUILD),16,8)
endif

# the session and sequence state of the first order port
ifeq ($(UNIT),ut_txb_session)
export VERILOG_TOP_PARAMS   = PORT $(if $(UT_SPREAD_BUILD),4,2)
endif

# The book is laid out at 128 instruments, where the book and the leg mirror
# fit fakeregfile_128x64 columns. Synthesis keeps the full 16,384.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_book1)
export VERILOG_TOP_PARAMS   = INSTRS 128
endif

# At 40 % the router left thousands of M2 and M3 spacing and end-of-line
# violations in its first pass on the book (M2 and M3 at 34 % and 36 % in
# global routing) and on the host command block (44 % and 41 %), so their
# cells are spread further.
ifneq ($(filter $(UNIT),ut_book ut_host_cmd),)
CORE_UTILIZATION            = 30
PLACE_DENSITY               = 0.50
endif

# The two histogram macros of the time unit, side by side with their 10 um
# pin-edge halos, are wider than the core at 40 %.
ifeq ($(UNIT),ut_time)
CORE_UTILIZATION            = 25
endif

# The decoder is laid out at 8 types of 8 fields, 25,209 Yosys cells against 62,967 at 32 x 12.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_dec1)
export VERILOG_TOP_PARAMS   = TYPE_COUNT 8 FIELD_COUNT 8
endif

# The risk unit is laid out at 2 strategies of 64 slots on 2 ways, 38,772 Yosys cells in quote and 46,298 in spread against 185,356 and 456,447.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_risk1)
export VERILOG_TOP_PARAMS   = STRAT_COUNT 2 SLOT_COUNT 128 WAY_COUNT 2
endif

# The A/B arbiter is laid out with 256-word buffers and 4 packets a line, 19,509 Yosys cells against 37,717.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_arb1)
export VERILOG_TOP_PARAMS   = EBUF_DEPTH 256 PKT_WORDS 64 PKT_DEPTH 4 ORDER_DEPTH 8
endif

# The scheduler is laid out at 2 strategies with every order port, 2 sessions per port and the feed ports' verdicts, 15,593 (quote) and 22,833 (spread) Yosys cells against 58,640 and 149,718.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_sched1)
export VERILOG_TOP_PARAMS   = STRAT_COUNT 2 SESSION_COUNT $(if $(UT_SPREAD_BUILD),8,4) PORT_COUNT $(if $(UT_SPREAD_BUILD),4,2)
endif

# The first order port's transmit unit is laid out at 2 sessions and 8 late-fail entries with its full template RAM, 18,740 (quote) and 19,280 (spread) Yosys cells against 30,035 and 32,015.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_txb1)
export VERILOG_TOP_PARAMS   = PORT $(if $(UT_SPREAD_BUILD),4,2) SESSION_COUNT $(if $(UT_SPREAD_BUILD),8,4) FAIL_ENTRIES 8
endif

# The host unit is laid out at 2 strategies, 4 sessions, 2 reasons and 2 bursts, 91,304 cells after the flow's synthesis in quote.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_host1)
export VERILOG_TOP_PARAMS   = STRAT_COUNT 2 SESSION_COUNT 4 REASON_COUNT 2 BURST_COUNT 2
endif

# The event master is laid out alone at the reduced host's counts.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_host_evt1)
export VERILOG_TOP_PARAMS   = STRAT_COUNT 2 SESSION_COUNT 4 REASON_COUNT 2 BURST_COUNT 2
endif

# The trigger unit is laid out at 2 of each count but 256 rows, 2,048 instruments and 16 tags, 29,526 Yosys cells in quote and 30,815 in spread.
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_trg1)
export VERILOG_TOP_PARAMS   = WAY_COUNT 2 STRAT_COUNT 2 ROW_COUNT 256 INSTR_COUNT 2048 FIELD_COUNT 2 TERM_COUNT 2 ID_COUNT 2 TAG_COUNT 16
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# -noabc skips the generic ABC pass inside synth. That pass breaks up the
# Kogge-Stone carry logic, and full-adder mapping then builds ripple chains.
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =
export ABC_CLOCK_PERIOD_IN_PS = 3103
export SYNTH_MEMORY_MAX_BITS  = 4096
export SYNTH_CANONICALIZE_TCL = $(UT_ROOT)/syn/canonicalize.tcl
export UT_SHARED_MODULES      = ut_risk_gate ut_trg_way ut_sched_queue ut_sched_bucket ut_sched_snoop
export UT_RAM_BOX_BITS        = 4096
export UT_RAM_MACROS         ?= 0

# The trigger unit keeps the fields of eight messages in flip-flops
# (trg_fld_value_q, 96 x 64 bits) and reads all twelve fields of a message in
# one cycle. Its address spans 128 rows, so the flow's check sees 8,192 bits.
ifeq ($(UNIT),ut_trg)
export SYNTH_MEMORY_MAX_BITS  = 8192
endif

# At reduced size the host's counter and snapshot arrays fall below 4,096
# bits. The box limit is lowered so that they take the macros that they take
# at full size: the counters in both builds and the snapshot in spread
# (1,952 and 2,816 counter bits, 1,053 snapshot bits).
ifeq ($(UNIT)$(UT_RAM_MACROS),ut_host1)
export UT_RAM_BOX_BITS        = $(if $(UT_SPREAD_BUILD),1024,1536)
endif

# On the flat netlist ABC's speed script ran for over 25 minutes on ut_dec and
# over 10 minutes on ut_risk (about 300,000 AIG nodes) without finishing, and
# ut_host never finished. The spread ut_sched, with 16 queues on four order
# ports, was still in ABC after 15 minutes. These units, and ut_trg with its
# eight ways, are mapped one sub-module at a time.
ifneq ($(filter $(UNIT),ut_dec ut_trg ut_risk ut_host ut_sched),)
export SYNTH_HIERARCHICAL     = 1
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
UT_MACROS            = fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(UT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
# Hold is repaired to +20 ps, not to zero, because detailed routing moves
# short paths by a few picoseconds after the last repair (ut_txb_xgmii ended
# at -1.4 ps with no margin).
export HOLD_SLACK_MARGIN = 20
# Every macro has its pins on one long edge. Placed side by side with a 2 um
# halo, one macro's pin edge faced the next one's back across 4 um, and
# detailed routing of the book and the risk gate stalled there. A wide
# horizontal halo keeps a routing channel at every pin edge.
export MACRO_PLACE_HALO  = 10 2
export GDS_ALLOW_EMPTY   = fake.*
export PRE_CTS_TCL       = $(UT_ROOT)/syn/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(UT_ROOT)/syn/pnr_corners.tcl
