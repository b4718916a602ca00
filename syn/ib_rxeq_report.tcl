# =============================================================================
# ib_rxeq_report.tcl : sign-off figures of the routed block
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack per corner
# Worst setup and hold slack at each corner, after extraction
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report [format "slack %-3s setup %10.2f hold %10.2f" $corner $setup $hold]
}

# Routed nets
# A signal net with two or more pins and no wire is unrouted
set block    [ord::get_db_block]
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "nets %d unrouted %d" $nets $unrouted]
close $report
