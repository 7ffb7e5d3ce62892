# Figures of the routed block

set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

# Write the slack of each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $figures [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# List the worst paths of each corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set ends [find_timing_paths -path_delay $min_max -corner $corner \
      -group_path_count 10 -sort_by_slack -slack_max 0]
    foreach end $ends {
      puts $figures [format "path %s %s %.1f %s %s" $corner $check \
        [get_property $end slack] \
        [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
    }
  }
}

# Write the clock-gating checks of each corner
source $::env(TK_ROOT)/pnr/clock_gates.tcl
set gates [clock_gates]
set gate_pins [clock_gate_pins $gates]
foreach corner $::env(CORNERS) {
  foreach check {setup hold} {
    puts $figures "gating [gating_line $gates $gate_pins $corner $check]"
  }
}
if {[llength $gates]} {
  report_checks -to $gate_pins -corner WC -path_delay max -group_path_count 5 \
    -format full_clock_expanded > $::env(REPORTS_DIR)/6_gating_WC_setup.rpt
  report_checks -to $gate_pins -corner BC -path_delay min -group_path_count 5 \
    -format full_clock_expanded > $::env(REPORTS_DIR)/6_gating_BC_hold.rpt
}

# Write the clock tree's insertion delay at each corner
# These are the first and last arrivals at a register clock pin, for the port
# budgets of pnr/budgets.tcl.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $corner -digits 1
  set latency_report [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $latency_report -> early late]} {
    error "final_figures: no clock latency at $corner"
  }
  puts $figures [format "insertion %s early %.1f late %.1f" $corner $early $late]
}

# Count the signal nets that have pins to join but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "final_figures: unrouted net [$net getName]"
    }
  }
}
puts $figures "unrouted_nets $unrouted"

# Check the kept layout against the router's rules
# The repair on the routed wires routes its changes after the router's own
# count, so the count of the route step does not cover the final layout.
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt -fixed_pairs off -marker_name final_drc
set markers [[ord::get_db_block] findMarkerCategory final_drc]
if {$markers eq "NULL" || $markers eq ""} {
  error "final_figures: the design rule check left no markers"
}
puts $figures "drc_final [$markers getMarkerCount]"

close $figures
puts "final_figures: figures written to $figures_file"
