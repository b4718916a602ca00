# =============================================================================
# ib_rxeq_cts.tcl : layout step after clock tree synthesis
# =============================================================================

# Reset timing
# The reset nets are buffered by now, so the false path set after reading the
# netlist (ib_rxeq_place.tcl) is taken back and every later step times and
# repairs them like data.
set reset_ports [get_ports -quiet i_*rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}

# Reset hold repair
# A block that sets RESET_HOLD_BUFFER_PERCENT repairs hold here, with the
# reset paths timed, so that the repair after global routing has room left.
if {[info exists ::env(RESET_HOLD_BUFFER_PERCENT)]} {
  estimate_parasitics -placement
  repair_timing -hold -hold_margin 0 -max_buffer_percent $::env(RESET_HOLD_BUFFER_PERCENT) -verbose
  detailed_placement
  check_placement -verbose
}
