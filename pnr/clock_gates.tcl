# Clock-gating checks

# Find every clock gate
proc clock_gates {} {
  set gates {}
  foreach cell [get_cells -hierarchical -quiet *] {
    if {[string match ICG* [get_property $cell ref_name]]} {
      lappend gates $cell
    }
  }
  return $gates
}

# Find the enable and test-enable pins of the gates
# The timer reports the checks of an integrated gate as checks at these pins,
# in the clock's own path group.
proc clock_gate_pins {gates} {
  set pins {}
  foreach gate $gates {
    foreach pin [get_pins -of_objects $gate] {
      if {[get_property $pin lib_pin_name] in {ENA SE}} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# Give the worst clock-gating check of one corner
# A gate without a timed check is an error, because its enable would then go
# unchecked.
proc gating_line {gates pins corner check} {
  set min_max [expr {$check eq "setup" ? "max" : "min"}]
  set count [llength $gates]
  if {$count == 0} {
    return [format "%s %s gates 0 worst none" $corner $check]
  }
  set ends [find_timing_paths -to $pins -path_delay $min_max -corner $corner \
    -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "clock_gates: no $check check at a gate enable at $corner"
  }
  set end [lindex $ends 0]
  return [format "%s %s gates %d worst %.1f %s %s" $corner $check $count \
    [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]]
}
