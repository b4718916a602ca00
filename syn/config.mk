# =============================================================================
# config.mk : layout settings of every block on ASAP7
# =============================================================================

# The block, its netlist and the output folder are given on the command line
# (DESIGN_NAME, SYNTH_NETLIST_FILES, WORK_HOME).
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM              = asap7
export DESIGN_NICKNAME       = $(DESIGN_NAME)
export VERILOG_FILES         = $(SYNTH_NETLIST_FILES)
export SDC_FILE              = $(SYN_DIR)/ib_rxeq.sdc
export POST_CTS_TCL          = $(SYN_DIR)/ib_rxeq_cts.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/ib_rxeq_report.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY       = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     ?= 45
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# ib_regs has about 6,800 ports, more than the edges of its core hold at every
# second track, so it gets a larger core and pins on every track
ifeq ($(DESIGN_NAME),ib_regs)
export CORE_UTILIZATION      = 35
export PLACE_PINS_ARGS       = -min_distance 1 -min_distance_in_tracks
endif

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Setup and hold are repaired to zero slack with no margin, over every path
export TNS_END_PERCENT       = 100
export SETUP_SLACK_MARGIN    = 0
export HOLD_SLACK_MARGIN     = 0
