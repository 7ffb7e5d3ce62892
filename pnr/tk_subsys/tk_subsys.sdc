# tk_subsys layout constraints

# Start from the constraints of synthesis
source $::env(TK_ROOT)/syn/tk_top.sdc

# Give the ports to the other block their budgets
source $::env(TK_ROOT)/pnr/budgets.tcl
budget::constrain_crossings tk_subsys

# Expect the clock tree's latency at WC until the tree is built
# The port delays count from the ideal edge and already hold the other
# block's latency. Without this the input paths would lose the latency before
# the tree exists. A propagated clock drops it.
set_clock_latency $budget::insertion(tk_subsys,WC,early) [get_clocks clk]
