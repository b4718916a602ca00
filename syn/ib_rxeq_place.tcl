# =============================================================================
# ib_rxeq_place.tcl : layout step after reading the netlist
# =============================================================================

# Reset timing
# A reset net has no buffer tree until the placement repairs it, and its
# fanout is in the thousands, so its delay would steer placement. The resets
# are left untimed here and timed again after the clock tree (ib_rxeq_cts.tcl).
set reset_ports [get_ports -quiet i_*rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
