# Timing models of one routed block

foreach name {LIB_DIR BLOCK BLOCK_RESULTS MODEL_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "block_model: $name is not set"
  }
  set $name $::env($name)
}
set start [clock seconds]

# Read the libraries of both corners
source [file join [file dirname [info script]] corner_libs.tcl]
read_corner_libraries $LIB_DIR

# Read the routed block
foreach file {6_final.v 6_final.spef 6_final.sdc} {
  if {![file exists $BLOCK_RESULTS/$file]} {
    error "block_model: no $BLOCK_RESULTS/$file"
  }
}
read_verilog $BLOCK_RESULTS/6_final.v
link_design $BLOCK
read_spef $BLOCK_RESULTS/6_final.spef
puts "block_model: $BLOCK linked with its parasitics after [expr {[clock seconds] - $start}] s"

# Constrain the block as its final timing did
# The flow's final constraints already time recovery and removal, which the
# reset crossing of tk_top needs. The model drops the port delays, loads and
# drives, and keeps the clock and the exceptions.
read_sdc $BLOCK_RESULTS/6_final.sdc
set_propagated_clock [all_clocks]
if {[llength [all_clocks]] != 1} {
  error "block_model: expected one clock in $BLOCK_RESULTS/6_final.sdc, found [llength [all_clocks]]"
}

# Write one model per corner
file mkdir $MODEL_DIR
foreach corner {WC BC} {
  set model $MODEL_DIR/${BLOCK}_$corner.lib
  write_timing_model -scene $corner -library_name ${BLOCK}_$corner -cell_name $BLOCK $model
  if {![file exists $model] || [file size $model] == 0} {
    error "block_model: no model $model"
  }
  puts "block_model: $BLOCK at $corner written to $model after [expr {[clock seconds] - $start}] s"
}

# Report the memory that the timer took
set status [open /proc/[pid]/status]
set peak_kb 0
foreach line [split [read $status] "\n"] {
  regexp {^VmHWM:\s+(\d+) kB} $line -> peak_kb
}
close $status
puts [format "block_model: %s done in %d s, peak %.2f GB" $BLOCK \
  [expr {[clock seconds] - $start}] [expr {$peak_kb / 1048576.0}]]
