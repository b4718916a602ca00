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
