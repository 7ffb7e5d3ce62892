# Port budgets between tk_core and tk_subsys
# Times in ps. Read by each block's layout constraints and by the timing of
# tk_top.

namespace eval budget {
  variable clock_period      1667
  variable clock_uncertainty 50
  variable wire_allowance    100
  variable clock_allowance   50

  # Least delay of the receiver's part of a crossing at BC
  # The driver is held to reach its port no earlier than the receiver's latest
  # register clock, less this part, plus the clock allowance. The receiver
  # takes that time, less the clock allowance again, as its least input
  # delay, so the top-level wire may be short enough to count as none.
  variable receiver_min 25

  # Insertion delay of each block's clock tree, first and last register
  # Measured on the routed block, as make pnr prints them.
  variable insertion
  array set insertion {
    tk_core,WC,early   451
    tk_core,WC,late    556
    tk_core,BC,early   254
    tk_core,BC,late    340
    tk_subsys,WC,early 374
    tk_subsys,WC,late  411
    tk_subsys,BC,early 210
    tk_subsys,BC,late  240
  }

  # Crossings: port of tk_core, port of tk_subsys, driving block, driver part,
  # receiver part, and the receiver's clock for hold
  # A crossing that ends at clock-gate enables is held against the receiver's
  # earliest clock (early), because the gates sit at the top of its clock tree.
  # Every other crossing is held against its latest register clock (late).
  # The channel-buffer and set-image writes leave flip-flops in tk_subsys and
  # fan out to a row decode in tk_core, so the core gets the larger part. The
  # start strobe is one compare deep in tk_subsys and loads every job register
  # of tk_core, so it gives the core 50 ps of the subsystem's usual part.
  # The attempt-pending flag and the gate test enable leave flip-flops of their
  # own and end at the enable of a clock gate, which is checked at the gate's
  # clock pin, ahead of the clock at the core's flip-flops. The test enable
  # also fans out to every gate of the core. Both give the core 100 ps of the
  # subsystem's usual part.
  variable crossings {
    {rst_n                  rst_sync_n             tk_subsys 400 1067 late}
    {flush                  regs_all_flush         tk_subsys 400 1067 late}
    {sched_core_start_valid sched_core_start_valid tk_subsys 550  917 late}
    {sched_core_job*        sched_core_job*        tk_subsys 600  867 late}
    {rrec_core_wr_*         rrec_core_wr_*         tk_subsys 400 1067 late}
    {fset_core_wr_*         fset_core_wr_*         tk_subsys 400 1067 late}
    {sched_core_pending     sched_core_pending     tk_subsys 300 1167 early}
    {regs_core_gate_test    regs_core_gate_test    tk_subsys 300 1167 early}
    {core_sched_start_ready core_sched_start_ready tk_core   400 1067 late}
    {core_sched_busy        core_sched_busy        tk_core   400 1067 late}
    {core_out_done_valid    core_out_done_valid    tk_core   400 1067 late}
    {core_out_result*       core_out_result*       tk_core   400 1067 late}
  }

  # Refuse budgets that do not compose
  foreach crossing $crossings {
    lassign $crossing core_port subsys_port driver driver_part receiver_part
    set total [expr {$driver_part + $receiver_part + $wire_allowance + $clock_allowance}]
    if {$total > $clock_period - $clock_uncertainty} {
      error "budgets: $core_port takes $total ps, over [expr {$clock_period - $clock_uncertainty}] ps"
    }
  }

  # Set the port delays of one block
  # An input delay is the time at which the driver's part ends, counted from
  # the ideal clock edge: the driving block's latest register clock, its part,
  # the wire and the clock allowance. An output delay is what the receiver
  # still needs after the port, less its earliest register clock.
  proc constrain_crossings {block} {
    variable crossings
    variable insertion
    variable wire_allowance
    variable clock_allowance
    variable receiver_min
    set other [expr {$block eq "tk_core" ? "tk_subsys" : "tk_core"}]
    foreach crossing $crossings {
      lassign $crossing core_port subsys_port driver driver_part receiver_part hold_clock
      set ports [get_ports [expr {$block eq "tk_core" ? $core_port : $subsys_port}]]
      if {[llength $ports] == 0} {
        error "budgets: no port $core_port / $subsys_port in $block"
      }
      if {$driver eq $block} {
        set max [expr {$receiver_part + $wire_allowance + $clock_allowance - $insertion($other,WC,early)}]
        set min [expr {$receiver_min - $clock_allowance - $insertion($other,BC,$hold_clock)}]
        set_output_delay -max $max -clock clk $ports
        set_output_delay -min $min -clock clk $ports
      } else {
        set max [expr {$insertion($other,WC,late) + $driver_part + $wire_allowance + $clock_allowance}]
        set min [expr {$insertion($block,BC,$hold_clock) - $receiver_min}]
        set_input_delay -max $max -clock clk $ports
        set_input_delay -min $min -clock clk $ports
      }
    }
  }
}
