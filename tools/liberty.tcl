# =============================================================================
# liberty.tcl : slow-corner cell libraries and the barred cells
# =============================================================================

# Cells that the layout flow bars on ASAP7: the fractional-drive cells, the
# scan flip-flops and the clock gates. Every synthesis reads the libraries
# through read_slow_corner, so no netlist holds a cell that the layout refuses.
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Slow corner, regular threshold, NLDM
proc slow_corner_libs {} {
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  set libs {}
  foreach pattern {AO_RVT_SS_nldm_*.lib* INVBUF_RVT_SS_nldm_*.lib* OA_RVT_SS_nldm_*.lib*
                   SEQ_RVT_SS_nldm_*.lib* SIMPLE_RVT_SS_nldm_*.lib*} {
    set hits [glob -nocomplain $lib_dir/asap7sc7p5t_$pattern]
    if {[llength $hits] != 1} {
      error "expected one Liberty file for $pattern in $lib_dir, found [llength $hits]"
    }
    lappend libs [lindex $hits 0]
  }
  return $libs
}

proc read_slow_corner {} {
  read_liberty -dont_use $::dont_use_cells [slow_corner_libs]
}
