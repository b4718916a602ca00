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
export POST_SYNTH_TCL        = $(SYN_DIR)/ib_rxeq_place.tcl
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

# ib_eq_adapt, ib_regs, ib_tr_gearbox, ib_cdest_store and ib_osc (about 25,200,
# 6,800, 5,000, 4,600 and 4,200 ports) have more ports than the edges of their
# cores hold at every second track, so they get larger cores and pins on every
# track
ifneq ($(filter $(DESIGN_NAME),ib_eq_adapt ib_regs ib_tr_gearbox ib_cdest_store ib_osc),)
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

# The reset paths of ib_regs reach about 7,000 registers. Once they are timed
# after the clock tree, their hold repair needs more buffers than the default
# share of the routing-stage repair allows, so the clock tree step repairs
# hold on them first with a larger share.
ifneq ($(filter $(DESIGN_NAME),ib_regs),)
export RESET_HOLD_BUFFER_PERCENT = 40
endif
