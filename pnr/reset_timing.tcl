# Reset timing from the clock tree on

# Take back the cut on the synchronized reset
# The reset net has been buffered by the design repair of placement, and the
# clock tree is built in this stage, so its recovery and removal checks are
# now meaningful. The stage writes its constraints without the cut, and every
# later stage times them.
unset_path_exceptions -from [get_ports rst_n]
puts "reset_timing: recovery and removal of rst_n are timed from here on"
