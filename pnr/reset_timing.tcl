# Reset timing from the clock tree on

# Take back the cut on the asynchronous pins
# The reset net has been buffered by the design repair of placement, and the
# clock tree is built in this stage, so recovery and removal are now
# meaningful. The stage writes its constraints without the cuts, and every
# later stage times them.
unset_path_exceptions -to [all_registers -async_pins]

# Take back the cut on rst_n where it carries the synchronized reset
if {[llength [get_cells -quiet u_rst_sync*]] == 0} {
  unset_path_exceptions -from [get_ports rst_n]
  puts "reset_timing: rst_n carries the synchronized reset and is timed"
}
puts "reset_timing: recovery and removal are timed from here on"
