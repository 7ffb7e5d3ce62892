# Power of tk_core from simulated activity

foreach name {TK_ROOT LIB_DIR POWER_NETLIST POWER_SDC POWER_RUNS POWER_REPORTS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "power: $name is not set"
  }
  set $name $::env($name)
}
set spef ""
if {[info exists ::env(POWER_SPEF)]} {
  set spef $::env(POWER_SPEF)
}
set start [clock seconds]

# Read the WC libraries alone, the netlist and its constraints
# One corner takes half the memory of the two that the layout reads.
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
define_corners WC
foreach lib $cell_libs {
  read_liberty [file join $LIB_DIR $lib]
}

# Give the router's database its technology, which it needs to link
if {[info commands read_lef] ne ""} {
  set lef_dir [file join [file dirname [file dirname $LIB_DIR]] lef]
  read_lef [file join $lef_dir asap7_tech_1x_201209.lef]
  read_lef [file join $lef_dir asap7sc7p5t_28_R_1x_220121a.lef]
}
foreach file [list $POWER_NETLIST $POWER_SDC] {
  if {![file exists $file]} {
    error "power: no file $file"
  }
}
read_verilog $POWER_NETLIST
link_design tk_core
puts "power: netlist $POWER_NETLIST"
read_sdc $POWER_SDC
if {$spef ne ""} {
  if {![file exists $spef]} {
    error "power: no parasitics $spef"
  }
  read_spef -corner WC $spef
  puts "power: parasitics from $spef"
} else {
  puts "power: no parasitics, wire loads only"
}
# Take the shortest clock period, in seconds
set period 0.0
foreach clock [all_clocks] {
  set clock_period [sta::time_ui_sta [get_property $clock period]]
  if {$period == 0.0 || $clock_period < $period} {
    set period $clock_period
  }
}
if {$period <= 0.0} {
  error "power: no clock in $POWER_SDC"
}
puts "power: clock period [format %.4g [expr {$period * 1e9}]] ns"

proc plain {name} {
  return [string map {"\\" ""} $name]
}

proc memory {} {
  set status [open /proc/self/status r]
  set text [read $status]
  close $status
  regexp {VmRSS:\s+(\d+)} $text -> rss
  return "[expr {$rss / 1024}] MB"
}
puts "power: design read, [memory]"

# Find the flip-flops and clock gates with their outputs, and count the nets
proc cells_with_outputs {pattern} {
  set found {}
  foreach inst [get_cells -hierarchical -filter "ref_name =~ $pattern"] {
    lappend found [list $inst [get_pins -of_objects $inst -filter "direction == output"]]
  }
  return $found
}

set flops {}
foreach pattern {DFF* ASYNC_DFF* SDF* DHL* DLL*} {
  set flops [concat $flops [cells_with_outputs $pattern]]
}
set gates [cells_with_outputs ICG*]
set drivers [sta::network_net_count]
set inputs {}
foreach port [get_ports *] {
  if {[get_property $port direction] eq "input"} {
    lappend inputs $port
  }
}
incr drivers [llength $inputs]
puts "power: [llength $flops] flip-flops, [llength $gates] clock gates, $drivers nets, [memory]"

# Name in the RTL of a flip-flop's register bit or a gate's clock output
proc rtl_flop_name {inst} {
  set name [plain [get_full_name $inst]]
  regsub {\$_[A-Za-z0-9_]+$} $name "" name
  return [string map {"/" "."} $name]
}

proc rtl_gate_name {inst} {
  return "[string map {"/" "."} [plain [get_full_name $inst]]].GCLK"
}

# Annotate one scenario and report its power at WC
proc annotate {file} {
  global flops gates inputs period
  set stream [open $file r]
  set header [gets $stream]
  if {![regexp {^# cycles (\d+)$} $header -> cycles] || $cycles == 0} {
    error "power: $file has no cycle count"
  }
  while {[gets $stream line] >= 0} {
    lassign [split $line "\t"] name toggles duty
    set activity($name) [list $toggles $duty]
  }
  close $stream

  set annotated 0
  set missing {}
  puts "power: annotating from $file, [memory]"
  foreach entry $flops {
    lassign $entry inst outputs
    set name [rtl_flop_name $inst]
    if {![info exists activity($name)]} {
      lappend missing $name
      continue
    }
    lassign $activity($name) toggles duty
    foreach pin $outputs {
      set pin_duty [expr {[string match *N [get_property $pin lib_pin_name]] ? 1.0 - $duty : $duty}]
      set_power_activity -pins $pin -activity $toggles -duty $pin_duty
      incr annotated
    }
  }
  set flops_matched [expr {[llength $flops] - [llength $missing]}]
  puts "power: flip-flops annotated, [memory]"

  set gates_matched 0
  foreach entry $gates {
    lassign $entry inst outputs
    set name [rtl_gate_name $inst]
    if {![info exists activity($name)]} {
      lappend missing $name
      continue
    }
    lassign $activity($name) toggles duty
    foreach pin $outputs {
      set_power_activity -pins $pin -activity $toggles -duty $duty
      incr annotated
    }
    incr gates_matched
  }

  set inputs_matched 0
  foreach port $inputs {
    set name [get_full_name $port]
    if {$name eq "clk"} continue
    if {![info exists activity($name)]} {
      lappend missing $name
      continue
    }
    lassign $activity($name) toggles duty
    set_power_activity -input_ports $port -activity $toggles -duty $duty
    incr annotated
    incr inputs_matched
  }
  return [list $annotated $flops_matched $gates_matched $inputs_matched $missing]
}

# Name the inputs at the head of every report
set sources [list "NETLIST $POWER_NETLIST" "CONSTRAINTS $POWER_SDC" \
               "PARASITICS [expr {$spef eq "" ? "none" : $spef}]"]
set results [open $POWER_REPORTS/power.txt w]
puts $results [join $sources "\n"]
foreach run $POWER_RUNS {
  lassign [split $run ":"] scenario gating file
  set begin [clock milliseconds]
  lassign [annotate $file] annotated flops_matched gates_matched inputs_matched missing
  puts "power: annotated, [memory]"
  set power [sta::design_power [sta::find_scene WC]]
  set total [lindex $power 3]
  set leakage [lindex $power 2]
  set dynamic [expr {[lindex $power 0] + [lindex $power 1]}]
  set fraction [expr {double($annotated) / $drivers}]
  set line [format "POWER %s %s dynamic %.6e leakage %.6e total %.6e annotated %.4f flops %d/%d gates %d/%d inputs %d/%d" \
              $scenario $gating $dynamic $leakage $total $fraction $flops_matched [llength $flops] \
              $gates_matched [llength $gates] $inputs_matched [expr {[llength $inputs] - 1}]]
  puts $line
  puts $results $line
  foreach name [lrange $missing 0 19] {
    puts $results "MISSING $scenario $gating $name"
  }
  set report $POWER_REPORTS/${scenario}_${gating}.rpt
  set stream [open $report w]
  puts $stream [join $sources "\n"]
  close $stream
  report_power -scene WC >> $report
  puts "power: $scenario, gates $gating, [expr {[clock milliseconds] - $begin}] ms, [memory]"
}
close $results
puts "power: done in [expr {[clock seconds] - $start}] s"
