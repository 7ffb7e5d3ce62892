# Slow-corner synthesis script
#
#   gatesyn tools/synth.tcl TOP OUTDIR SDC THREADS [-stages DIR] [-keep MODULE...]
#     [-levels MODULE...]
#     -libs LIB... -files FILE...

# Split the arguments
lassign $argv top outdir sdc threads
set libs {}
set files {}
set stages {}
set keep {}
set levels {}
set list ""
foreach word [lrange $argv 4 end] {
  switch -- $word {
    -libs   { set list libs }
    -files  { set list files }
    -stages { set list stages }
    -keep   { set list keep }
    -levels { set list levels }
    default { lappend $list $word }
  }
}
if {$top eq "" || [llength $libs] == 0 || [llength $files] == 0} {
  puts "ERROR: synth.tcl needs TOP OUTDIR SDC THREADS -libs ... -files ..."
  exit 2
}

# Read the libraries
# The first library sets the time unit, so the caller lists the standard cells
# (ps) ahead of the memory macros (ns).
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
set_thread_count $threads

# Keep the clock gates of the RTL and add none
# The platform bars ICG*, but a barred cell placed by the RTL would stay
# unsized in the layout. Gates of gatesyn's own choosing would differ from the
# RTL, which the equivalence check compares cell for cell.
set_clock_gating -off

# Read the design
read_rtl -top $top $files
set_reset_inputs rst_n

# Keep the named modules whole, so that each can be proved against its RTL
if {[llength $keep]} {
  set_keep_hierarchy -ports {*}$keep
}

# Keep the named modules as levels of the netlist for a hierarchical layout
if {[llength $levels]} {
  set_keep_hierarchy {*}$levels
}

# Keep every register in the polarity of the RTL so that equivalence can match it
set_design_rules -same_polarity

# Constrain and build
read_sdc $sdc
puts "synth: building $top"
if {[llength $stages]} {
  # The stages guide the equivalence checker and leave the netlist unchanged
  file mkdir [lindex $stages 0]
  synthesize -stages [lindex $stages 0]
} else {
  synthesize
}

# Write the reports and the netlist
report_results > $outdir/results.rpt
report_checks -path_count 3 > $outdir/timing.rpt
report_checks -path_count 100 -format end > $outdir/endpoints.rpt
report_estimate -path_count 4 > $outdir/estimate.rpt
report_design_area > $outdir/area.rpt
report_cell_usage >> $outdir/area.rpt

# Report the clock-gating checks on the gate enables
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
set gating [open $outdir/gating.rpt w]
puts $gating "clock gates [llength $gates]"
close $gating
if {[llength $gates]} {
  report_checks -to [get_pins -hierarchical */ENA] -format end -path_count 1000 >> $outdir/gating.rpt
  report_checks -to [get_pins -hierarchical */ENA] -path_count 3 >> $outdir/gating.rpt
}
write_netlist $outdir/$top.v
puts "synth: reports written to $outdir"
