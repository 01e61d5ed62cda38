# =============================================================================
# config.mk: layout settings of the slice for the stock flow
# =============================================================================

# The netlist comes from synthesis outside the flow, given by make as
# SYNTH_NETLIST_FILES.
LAYOUT_DIR              := $(dir $(abspath $(DESIGN_CONFIG)))

export DESIGN_NAME       = wsc_slice
export DESIGN_NICKNAME   = wsc_slice
export PLATFORM          = asap7

export SDC_FILE          = $(LAYOUT_DIR)wsc_slice.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 60
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.70

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------

# Every failing endpoint is repaired, not only the worst tenth
export TNS_END_PERCENT   = 100
# Setup is repaired to 20 ps, because detailed routing took up to 1.6 ps
# from the setup slack that the repair had left on the output paths of a
# unit
export SETUP_SLACK_MARGIN = 20
# Hold is repaired to 50 ps, because detailed routing took up to 42 ps from
# the hold slack that the repair had left on the output paths of a unit
export HOLD_SLACK_MARGIN = 50

# The repair of the clock tree stage runs in tree_latency.tcl, once the
# tree is padded to its target and the ports count from it
export SKIP_CTS_REPAIR_TIMING = 1

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------

export PRE_CTS_TCL           = $(LAYOUT_DIR)reset_delays.tcl
export POST_CTS_TCL          = $(LAYOUT_DIR)tree_latency.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)corner_report.tcl
