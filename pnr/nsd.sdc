# =============================================================================
# nsd.sdc
# Layout constraints of both Nisida-DPD builds
# =============================================================================

# -----------------------------------------------------------------------------
# Clock and ports, as in synthesis
# -----------------------------------------------------------------------------
# The flow reads this file once and writes its own copy, so the path is taken
# from the flow's variable and not from the folder of that copy.
source [file join [file dirname $::env(SDC_FILE)] .. syn nsd.sdc]

# -----------------------------------------------------------------------------
# Reset pins before placement
# -----------------------------------------------------------------------------
# The reset synchronizer drives every clear pin through one unbuffered net
# until placement buffers it, so recovery and removal are not timed before
# then. time_all_pins.tcl removes this exception from the resize step on.
set_false_path -to [all_registers -async_pins]
