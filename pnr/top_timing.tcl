# Timing of tk_top from the routed blocks

foreach name {TK_ROOT LIB_DIR TOP_NETLIST TOP_REPORTS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "top_timing: $name is not set"
  }
  set $name $::env($name)
}
set start [clock seconds]

# Take the blocks from their routed netlists, or from their timing models
# when TOP_MODELS names the folder of the models
set models ""
if {[info exists ::env(TOP_MODELS)]} {
  set models $::env(TOP_MODELS)
}
if {$models eq ""} {
  foreach name {CORE_RESULTS SUBSYS_RESULTS} {
    if {![info exists ::env($name)] || $::env($name) eq ""} {
      error "top_timing: $name is not set"
    }
    set $name $::env($name)
  }
}
source $TK_ROOT/pnr/budgets.tcl
source $TK_ROOT/pnr/clock_gates.tcl

proc find_scene_named {name} {
  if {[info commands sta::find_scene] ne ""} {
    return [sta::find_scene $name]
  }
  return [sta::find_corner $name]
}

# Read the libraries of both corners
source $TK_ROOT/pnr/corner_libs.tcl
read_corner_libraries $LIB_DIR

# Link tk_top with the routed blocks or their models
if {$models eq ""} {
  set netlists [list $CORE_RESULTS/6_final.v $SUBSYS_RESULTS/6_final.v $TOP_NETLIST]
} else {
  foreach corner {WC BC} {
    foreach block {tk_core tk_subsys} {
      set model $models/${block}_$corner.lib
      if {![file exists $model]} {
        error "top_timing: no model $model"
      }
      read_liberty -corner $corner $model
    }
  }
  set netlists [list $TOP_NETLIST]
}
foreach file $netlists {
  if {![file exists $file]} {
    error "top_timing: no netlist $file"
  }
  read_verilog $file
}
link_design tk_top

# Find the block instances
set core_instances {}
set subsys_instance ""
foreach instance [get_cells *] {
  switch [get_property $instance ref_name] {
    tk_core   { lappend core_instances [get_full_name $instance] }
    tk_subsys { set subsys_instance [get_full_name $instance] }
  }
}
if {[llength $core_instances] != 2 || $subsys_instance eq ""} {
  error "top_timing: expected two tk_core and one tk_subsys, found '$core_instances' and '$subsys_instance'"
}
set core_instances [lsort $core_instances]
puts "top_timing: cores $core_instances, subsystem $subsys_instance"

# Read the parasitics of each block
# Both cores take the SPEF of the one routed core. The models hold the
# parasitics of their blocks already.
if {$models eq ""} {
  foreach file [list $CORE_RESULTS/6_final.spef $SUBSYS_RESULTS/6_final.spef] {
    if {![file exists $file]} {
      error "top_timing: no parasitics $file"
    }
  }
  read_spef -path $subsys_instance $SUBSYS_RESULTS/6_final.spef
  foreach core $core_instances {
    read_spef -path $core $CORE_RESULTS/6_final.spef
  }
}
puts "top_timing: linked after [expr {[clock seconds] - $start}] s"

# Constrain the ports of tk_top as synthesis does, and time the resets
# The cut on the asynchronous pins only served placement, so its line is left
# out here. Setting and then lifting it takes the timer far longer than the
# timing itself on a design of this size. The raw rst_n keeps its cut,
# because only the synchronizer's first stage takes it.
set async_cut {set_false_path -to [all_registers -async_pins]}
set sdc_file [open $TK_ROOT/syn/tk_top.sdc]
set sdc_lines [split [read $sdc_file] "\n"]
close $sdc_file
set cut_line [lsearch -exact $sdc_lines $async_cut]
if {$cut_line < 0} {
  error "top_timing: no line '$async_cut' in syn/tk_top.sdc"
}
uplevel #0 [join [lreplace $sdc_lines $cut_line $cut_line] "\n"]

# Give each core its own clock at its clock pin
# The clock on the port of tk_top reaches the subsystem. A clock of its own
# per core lets the crossings alone carry the allowances below, as
# inter-clock uncertainty.
proc block_pin {instance port} {
  foreach pin [get_pins -of_objects [get_cells $instance]] {
    if {[get_property $pin lib_pin_name] eq $port} {
      return $pin
    }
  }
  error "top_timing: no pin $port on $instance"
}
set core_clocks {}
foreach core $core_instances index {0 1} {
  create_clock -name clk_core$index -period $budget::clock_period [block_pin $core clk]
  lappend core_clocks clk_core$index
}
set_propagated_clock [all_clocks]
set_clock_uncertainty -setup $budget::clock_uncertainty [get_clocks $core_clocks]

# Add the top-level wire and the clock arrival difference to every crossing
# Setup loses the uncertainty, the wire and the clock allowance. Hold loses the
# clock allowance, since the wire may be short enough to count as none.
set crossing_setup [expr {$budget::clock_uncertainty + $budget::wire_allowance + $budget::clock_allowance}]
set crossing_hold $budget::clock_allowance
foreach core_clock $core_clocks {
  foreach {from to} [list clk $core_clock $core_clock clk] {
    set_clock_uncertainty -setup $crossing_setup -from [get_clocks $from] -to [get_clocks $to]
    set_clock_uncertainty -hold $crossing_hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# Check the parasitics
report_parasitic_annotation > $TOP_REPORTS/annotation.rpt

# Write the slack of each corner
set figures [open $TOP_REPORTS/top_figures.rpt w]
foreach corner {WC BC} {
  set scene [find_scene_named $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $figures [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# List the worst crossing paths in each direction
# The reset from the subsystem's synchronizer into each core is listed on its
# own, because the data crossings would crowd it out of the worst five.
set path_count 5
foreach core $core_instances index {0 1} {
  set inputs {}
  set outputs {}
  foreach pin [get_pins -of_objects [get_cells $core]] {
    if {[get_property $pin lib_pin_name] eq "clk"} {
      continue
    }
    if {[get_property $pin direction] eq "input"} {
      lappend inputs $pin
    } else {
      lappend outputs $pin
    }
  }
  set crossings [list core$index-subsys $outputs subsys-core$index $inputs \
    reset-core$index [block_pin $core rst_n] \
    pending-core$index [block_pin $core sched_core_pending] \
    gatetest-core$index [block_pin $core regs_core_gate_test]]
  foreach {direction pins} $crossings {
    foreach {corner check min_max} {WC setup max BC hold min} {
      set ends [find_timing_paths -through $pins -scenes $corner -path_delay $min_max \
        -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        error "top_timing: no $check path $direction at $corner"
      }
      foreach end $ends {
        puts $figures [format "crossing %s %s %s %.1f %s %s" $direction $corner $check \
          [get_property $end slack] \
          [get_full_name [get_property $end startpoint]] \
          [get_full_name [get_property $end endpoint]]]
      }
      report_checks -through $pins -scenes $corner -path_delay $min_max \
        -format full_clock_expanded -fields {input_pin net} \
        > $TOP_REPORTS/$direction.$corner.$check.rpt
    }
  }
}

# Write the clock-gating checks of each core
# The models hold a core's gates only as checks at its input ports, so they
# are judged in the layout of the block.
foreach core $core_instances index {0 1} {
  if {$models ne ""} {
    foreach corner {WC BC} {
      foreach check {setup hold} {
        puts $figures [format "gating core%d %s %s in_model" $index $corner $check]
      }
    }
    continue
  }
  set gates {}
  foreach gate [clock_gates] {
    if {[string first "$core/" [get_full_name $gate]] == 0} {
      lappend gates $gate
    }
  }
  if {[llength $gates] == 0} {
    error "top_timing: no clock gate in $core"
  }
  set gate_pins [clock_gate_pins $gates]
  foreach corner {WC BC} {
    foreach {check min_max} {setup max hold min} {
      puts $figures "gating core$index [gating_line $gates $gate_pins $corner $check]"
      report_checks -to $gate_pins -scenes $corner -path_delay $min_max \
        -group_path_count 5 -format full_clock_expanded > $TOP_REPORTS/gating-core$index.$corner.$check.rpt
    }
  }
}

# Write the worst paths of the whole at each corner
report_checks -scenes WC -path_delay max -group_path_count 10 -format end > $TOP_REPORTS/setup_WC.rpt
report_checks -scenes BC -path_delay min -group_path_count 10 -format end > $TOP_REPORTS/hold_BC.rpt
report_checks -scenes WC -path_delay max -format full_clock_expanded >> $TOP_REPORTS/setup_WC.rpt
report_checks -scenes BC -path_delay min -format full_clock_expanded >> $TOP_REPORTS/hold_BC.rpt

# Report the run time and the memory that the timer took
set status [open /proc/[pid]/status]
set peak_kb 0
foreach line [split [read $status] "\n"] {
  regexp {^VmHWM:\s+(\d+) kB} $line -> peak_kb
}
close $status
puts $figures [format "run_time_s %d peak_memory_gb %.2f" [expr {[clock seconds] - $start}] \
  [expr {$peak_kb / 1048576.0}]]

close $figures
puts "top_timing: figures written to $TOP_REPORTS/top_figures.rpt"
