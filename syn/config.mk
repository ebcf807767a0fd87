# ============================================================================
# config.mk : OpenROAD flow settings for one unit on ASAP7
# ============================================================================
# Passed to the flow as DESIGN_CONFIG. UNIT names the top module and UT_BUILD
# the localparam set (quote or spread).

UNIT     ?= ut_book
UT_BUILD ?= quote
UT_ROOT  := $(abspath $(dir $(DESIGN_CONFIG))..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(UNIT)
export DESIGN_NICKNAME      = $(UNIT)
export FLOW_VARIANT         = $(UT_BUILD)
export VERILOG_FILES        = $(addprefix $(UT_ROOT)/,$(shell grep -v '^+' $(UT_ROOT)/rtl/$(UT_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(UT_ROOT)/rtl/include $(UT_ROOT)/rtl/include/$(UT_BUILD)
export SDC_FILE             = $(UT_ROOT)/syn/ut_unit.sdc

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
export SYNTH_CANONICALIZE_TCL = $(UT_ROOT)/syn/ram_boxes.tcl
export UT_RAM_BOX_BITS        = 4096

# The trigger unit keeps the fields of eight messages in flip-flops
# (trg_fld_value_q, 96 x 64 bits) and reads all twelve fields of a message in
# one cycle. Its address spans 128 rows, so the flow's check sees 8,192 bits.
ifeq ($(UNIT),ut_trg)
export SYNTH_MEMORY_MAX_BITS  = 8192
endif

# On the flat netlist ABC's speed script ran for over 25 minutes on ut_dec and
# over 10 minutes on ut_risk (about 300,000 AIG nodes) without finishing. These
# units, and ut_trg with its eight ways, are mapped one sub-module at a time.
ifneq ($(filter $(UNIT),ut_dec ut_trg ut_risk),)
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
# Layout
# ----------------------------------------------------------------------------
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
