# ============================================================================
# config.mk : layout settings of one instance on ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME    ?= sbg_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(LAYOUT_ROOT)/syn/sbg_top.sdc

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------

export MACROS          = fakeram7_256x256 fakeram_256x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 50
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export TNS_END_PERCENT    = 100

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------

export POST_CTS_TCL          = $(LAYOUT_ROOT)/syn/layout/cts_hold.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(LAYOUT_ROOT)/syn/layout/grt_hold.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/layout/corner_slack.tcl
