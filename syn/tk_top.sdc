# Turku-SCL timing constraints
# Times in ps and loads in fF, the units of the ASAP7 libraries.

# Clock
# The setup uncertainty stands for jitter and for the skew of a clock tree
# that is not built before placement.
create_clock -name clk -period 1667 [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# The clock gates pass clk on through their Liberty arcs, so the gated clocks
# need no clock of their own, and their enables are timed as clock-gating
# checks at each gate's clock pin.

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

# Port budget: 500 ps (30 % of the period) outside the block on each side, so a
# path that crosses one port keeps two thirds of the cycle inside the block and
# a path through two neighbouring units still has 40 % for its logic.
set_input_delay  -max 500 -clock clk $data_inputs
set_input_delay  -min  30 -clock clk $data_inputs
set_output_delay -max 500 -clock clk $data_outputs
set_output_delay -min  30 -clock clk $data_outputs

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs

# Reset
# Where the block holds the reset synchronizer (tk_top, tk_subsys), rst_n is the
# raw reset and the synchronizer's first stage takes it asynchronously, so its
# paths stay cut. Elsewhere (tk_core, a unit synthesized alone) rst_n carries
# the synchronized reset and has the port delays of a data input.
set_input_delay  -max 500 -clock clk [get_ports rst_n]
set_input_delay  -min  30 -clock clk [get_ports rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# Cut recovery and removal until the reset net is buffered
# Synthesis and placement see the reset as one unbuffered net with thousands
# of loads, so only data pins are timed there. The layout takes this cut back
# at the clock tree stage (pnr/reset_timing.tcl), together with the cut on a
# synchronized rst_n, and times recovery and removal from then on.
set_false_path -to [all_registers -async_pins]
