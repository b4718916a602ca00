# =============================================================================
# synth.tcl : synthesis and slow-corner timing with gatesyn
# =============================================================================
# gatesyn tools/synth.tcl TOP OUT_DIR [NAME=VALUE ..] [keep=MODULE,MODULE ..]
#   [box=MODULE,MODULE ..]

set top      [lindex $argv 0]
set out      [lindex $argv 1]
set defines  {}
set keep     {}
set boxes    {}
foreach word [lrange $argv 2 end] {
  if {[string match keep=* $word]} {
    set keep [split [string range $word 5 end] ,]
  } elseif {[string match box=* $word]} {
    set boxes [split [string range $word 4 end] ,]
  } else {
    lappend defines $word
  }
}
set file_list rtl/ib_rxeq.f
set sdc      syn/ib_rxeq.sdc

file mkdir $out

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] liberty.tcl]
read_slow_corner

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set sources {}
set list_dir [file dirname $file_list]
set fh [open $file_list r]
foreach line [split [read $fh] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne "" && ![string match {[-+]*} $line]} {
    lappend sources $list_dir/$line
  }
}
close $fh

set define_args {}
foreach define $defines {
  lappend define_args -define $define
}
set_design_rules -same_polarity
set_thread_count 4
if {[llength $keep] > 0} {
  set_keep_hierarchy -ports {*}$keep
}
set box_args {}
foreach box $boxes {
  lappend box_args -blackbox $box
}
read_rtl -top $top {*}$box_args {*}$define_args {*}$sources
read_sdc $sdc

# -----------------------------------------------------------------------------
# Unit outputs
# -----------------------------------------------------------------------------
# Every output must be the output of one flip-flop, through buffers and
# inverters at most, so that unit-by-unit timing covers each path between
# units. Outputs driven by logic or straight from an input are listed, and
# constant outputs (tie cells) are listed apart.
proc input_count {cell} {
  set count 0
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    incr count
  }
  return $count
}

proc check_outputs {file} {
  set registers {}
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] 1
  }
  set outputs [all_outputs]
  if {[llength $outputs] == 0} {
    error "output check: the design has no outputs"
  }
  set fh [open $file w]
  set failed 0
  foreach port $outputs {
    set name [get_full_name $port]
    set starts [get_fanin -to $port -startpoints_only]
    set from_input 0
    foreach start $starts {
      if {[get_property $start is_port]} {
        set from_input 1
      }
    }
    set gates 0
    foreach cell [get_fanin -to $port -only_cells] {
      if {![dict exists $registers [get_full_name $cell]] && [input_count $cell] > 1} {
        incr gates
      }
    }
    if {$from_input} {
      puts $fh "$name\tfrom an input"
      incr failed
    } elseif {[llength $starts] == 0 && $gates == 0} {
      puts $fh "$name\tconstant"
    } elseif {$gates > 0 || [llength $starts] != 1} {
      puts $fh "$name\tlogic: [llength $starts] registers, $gates gates"
      incr failed
    }
  }
  close $fh
  puts "Outputs: [llength $outputs] checked, $failed not driven by a flip-flop alone (listed in $file)"
  return $failed
}

# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
synthesize

write_netlist $out/$top.v
report_estimate -path_count 4
report_design_area
stat
report_cell_usage
report_wns -max
report_wns -min
report_tns -max

# The output check runs ahead of the path reports, which take the most memory
# on the largest units, so that a run stopped there still has its result.
check_outputs $out/outputs.txt
report_checks -path_delay max -path_count 5
report_checks -path_delay min -path_count 2

# -----------------------------------------------------------------------------
# Lane borders
# -----------------------------------------------------------------------------
# Paths into and out of each lane box, against the limits of the constraints.
# A box pin that the constraints leave without a limit has no timed path, and
# its border would pass unchecked, so that stops the run.
proc report_box {box out} {
  set inputs  {}
  set outputs {}
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $box"] {
    foreach pin [get_pins -of_objects $cell] {
      if {[string match */i_clk [get_full_name $pin]]} {
        continue
      }
      if {[get_property $pin direction] eq "input"} {
        lappend inputs $pin
      } else {
        lappend outputs $pin
      }
    }
  }
  puts "Lane borders of $box: [llength $inputs] input pins, [llength $outputs] output pins"
  if {[llength $inputs] == 0 || [llength $outputs] == 0} {
    error "lane borders: no pins found on the box $box"
  }
  report_checks -path_delay max -to $inputs -path_count 2 > $out/borders_${box}_in.txt
  report_checks -path_delay max -from $outputs -path_count 2 > $out/borders_${box}_out.txt

  foreach file [list $out/borders_${box}_in.txt $out/borders_${box}_out.txt] {
    set fh [open $file r]
    set text [read $fh]
    close $fh
    puts -nonewline $text
    if {![regexp {slack \((met|violated)\)} $text]} {
      error "lane borders: no timed path in $file, the constraints set no limit at the pins of $box"
    }
  }
}

foreach box $boxes {
  report_box $box $out
}
