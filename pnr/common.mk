# =============================================================================
# common.mk
# Layout settings shared by both builds
# =============================================================================

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = ihp-sg13g2
export SDC_FILE        = $(PNR_HOME)/nsd.sdc

# The netlist comes from the project's own synthesis run
export VERILOG_FILES  ?= $(SYNTH_NETLIST_FILES)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNERS         = slow fast

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 50
export PLACE_DENSITY     = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export SETUP_SLACK_MARGIN = 0.0
export HOLD_SLACK_MARGIN  = 0.2
export TNS_END_PERCENT    = 100

# -----------------------------------------------------------------------------
# Reset timing and the sign-off report
# -----------------------------------------------------------------------------
# Asynchronous clear pins are left untimed until placement has buffered the
# reset net, and timed from the resize step on (see nsd.sdc).
export PRE_RESIZE_TCL                   = $(PNR_HOME)/time_all_pins.tcl
export PRE_DETAIL_PLACE_TCL             = $(PNR_HOME)/time_all_pins.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_HOME)/time_all_pins.tcl
export PRE_CTS_TCL                      = $(PNR_HOME)/time_all_pins.tcl
export POST_FINAL_REPORT_TCL            = $(PNR_HOME)/signoff.tcl

# -----------------------------------------------------------------------------
# Fill
# -----------------------------------------------------------------------------
# Fill cells alone, without decaps, because the decap cells break the PDK's
# Metal1 rule M1.b in its sign-off DRC.
export FILL_CELLS      = sg13g2_fill_1 sg13g2_fill_2
