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
export UT_SHARED_MODULES      = ut_risk_gate ut_trg_way
export UT_RAM_BOX_BITS        = 4096
export UT_RAM_MACROS         ?= 0

# The trigger unit keeps the fields of eight messages in flip-flops
# (trg_fld_value_q, 96 x 64 bits) and reads all twelve fields of a message in
# one cycle. Its address spans 128 rows, so the flow's check sees 8,192 bits.
ifeq ($(UNIT),ut_trg)
export SYNTH_MEMORY_MAX_BITS  = 8192
endif

# On the flat netlist ABC's speed script ran for over 25 minutes on ut_dec and
# over 10 minutes on ut_risk (about 300,000 AIG nodes) without finishing, and
# ut_host never finished. These units, and ut_trg with its eight ways, are
# mapped one sub-module at a time.
ifneq ($(filter $(UNIT),ut_dec ut_trg ut_risk ut_host),)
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
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export PRE_CTS_TCL       = $(UT_ROOT)/syn/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(UT_ROOT)/syn/pnr_corners.tcl
