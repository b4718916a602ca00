# =============================================================================
# ib_rxeq.sdc : clock and port timing, in library units (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 3125
set clock_port   [get_ports i_clk]

create_clock -name i_clk -period $clock_period $clock_port

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Resets are synchronous, so they are timed like data at the flip-flop data
# pins, and no recovery or removal check applies.
set input_max   [expr {0.30 * $clock_period}]
set input_min   [expr {0.02 * $clock_period}]
set output_max  [expr {0.30 * $clock_period}]
set output_min  [expr {-0.02 * $clock_period}]

# A lane module is built once for all its places. Inputs that reach logic of
# a lane are mostly driven by flip-flops of the unit that hold the true value,
# so they arrive after the clock-to-output time, an inverter and the feed
# wire. Outputs that leave logic of a lane end at flip-flops of the unit over
# one wire. The unit side of a lane border therefore gets 0.15 of the period
# and the lane the rest. Inputs that end at a flip-flop of the lane, such as
# the operand copies, have room to spare. The split applies to a lane
# synthesized alone and to the pins of a lane that stands as a box in its
# unit. A lane kept and built with its unit is split by the estimate of
# synthesis instead, border by border.
set lane_share 0.15
set kept_lanes {ib_fft_r4_lane ib_cmul_lane ib_ifo_lane ib_tr_lane ib_eq_lane
                ib_cfo_lane ib_cpr_metric ib_demap_lane}
# The layout returns the design by its name and synthesis as an object, whose
# name is then read.
set design_name {}
catch {set design_name [current_design]}
if {[lsearch -exact $kept_lanes $design_name] < 0} {
  catch {set design_name [get_name $design_name]}
}
if {[lsearch -exact $kept_lanes $design_name] >= 0} {
  set input_max  [expr {$lane_share * $clock_period}]
  set output_max [expr {$lane_share * $clock_period}]
}

set input_ports [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -clock i_clk -max $input_max  $input_ports
set_input_delay  -clock i_clk -min $input_min  $input_ports
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Lane borders in a unit
# -----------------------------------------------------------------------------
# Only lanes that stand as boxes get these limits. Kept lanes are hierarchical
# cells and are skipped.
set lane_inputs  {}
set lane_outputs {}
foreach lane $kept_lanes {
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $lane"] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      if {[string match */i_clk [get_full_name $pin]]} {
        continue
      }
      if {[get_property $pin direction] eq "input"} {
        lappend lane_inputs $pin
      } else {
        lappend lane_outputs $pin
      }
    }
  }
}
if {[llength $lane_inputs] > 0} {
  set_max_delay [expr {$lane_share * $clock_period}] -to $lane_inputs
}
if {[llength $lane_outputs] > 0} {
  set_max_delay [expr {$lane_share * $clock_period}] -from $lane_outputs
}

# Before placement a reset net has no buffer tree and its fanout is in the
# thousands, so synthesis and placement time data pins only. The layout takes
# this exception off once the clock tree is built (ib_rxeq_cts.tcl), and a
# caller may set time_reset to 1 to time the resets from the start.
set reset_ports [get_ports -quiet i_*rst_n]
if {[llength $reset_ports] > 0 && (![info exists time_reset] || !$time_reset)} {
  set_false_path -from $reset_ports
}
