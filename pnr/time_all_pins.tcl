# =============================================================================
# time_all_pins.tcl
# Times recovery and removal from placement on
# =============================================================================

# Every step before clock tree synthesis reads the constraints of the
# floorplan again, so this runs ahead of each of them.
unset_path_exceptions -to [all_registers -async_pins]
