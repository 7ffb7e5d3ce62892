# Port budgets between tk_core and tk_subsys
# Times in ps. Read by each block's layout constraints and by the timing of
# tk_top.

namespace eval budget {
  variable clock_period      1667
  variable clock_uncertainty 50
  variable wire_allowance    100
  variable clock_allowance   50

  # Least delay of the receiver's part of a crossing at BC, by receiver
  # The driver is held to reach its port no earlier than the receiver's latest
  # register clock, less this part, plus the clock allowance. The receiver
  # takes that time, less the clock allowance again, as its least input
  # delay, so the top-level wire may be short enough to count as none. The
  # core's clock tree is the later one at BC too, so the core keeps a larger
  # part of the hold delay that its clock calls for, and the subsystem's
  # outputs to it need fewer hold buffers.
  variable receiver_min
  array set receiver_min {
    tk_core   65
    tk_subsys 25
  }

  # Insertion delay of each block's clock tree, first and last register
  # Measured on the routed block, as make pnr prints them.
  variable insertion
  array set insertion {
    tk_core,WC,early   536
    tk_core,WC,late    640
    tk_core,BC,early   300
    tk_core,BC,late    382
    tk_subsys,WC,early 311
    tk_subsys,WC,late  349
    tk_subsys,BC,early 182
    tk_subsys,BC,late  211
  }

  # Crossings: port of tk_core, port of tk_subsys, driving block, driver part,
  # receiver part, and the receiver's clock for hold
  # Both parts of a crossing count from one clock point, the driving block's
  # latest register clock at WC. The driver must reach its port within its
  # part, and the receiver gets what is left of the cycle after the driver's
  # part, the wire and the clock allowance, up to its own earliest register
  # clock. The receiver's part is the least of that which it needs.
  # A crossing that ends at clock-gate enables is held against the receiver's
  # earliest clock (early), because the gates sit at the top of its clock tree.
  # Every other crossing is held against its latest register clock (late).
  # The core's clock tree runs about 290 ps later than the subsystem's, so a
  # crossing into a core has that much more time and a crossing out of a core
  # that much less. The core's outputs leave registers, and their cycle is
  # shared between the two blocks from what remains.
  # The channel-buffer and set-image writes leave flip-flops in tk_subsys and
  # fan out to a row decode in tk_core, so the core gets the larger part. The
  # start strobe is one compare deep in tk_subsys and loads every job register
  # of tk_core, so it gives the core 50 ps more than the job word.
  # The attempt-pending flag and the gate test enable leave flip-flops of their
  # own and end at the enable of a clock gate, which is checked at the gate's
  # clock pin, ahead of the clock at the core's flip-flops. The test enable
  # also fans out to every gate of the core. Both give the core 100 ps more
  # than the writes.
  variable crossings {
    {rst_n                  rst_sync_n             tk_subsys 440 1067 late}
    {flush                  regs_all_flush         tk_subsys 440 1067 late}
    {sched_core_start_valid sched_core_start_valid tk_subsys 590  917 late}
    {sched_core_job*        sched_core_job*        tk_subsys 640  867 late}
    {rrec_core_wr_*         rrec_core_wr_*         tk_subsys 440 1067 late}
    {fset_core_wr_*         fset_core_wr_*         tk_subsys 440 1067 late}
    {sched_core_pending     sched_core_pending     tk_subsys 340 1167 early}
    {regs_core_gate_test    regs_core_gate_test    tk_subsys 340 1167 early}
    {core_sched_start_ready core_sched_start_ready tk_core   220  900 late}
    {core_sched_busy        core_sched_busy        tk_core   220  900 late}
    {core_out_done_valid    core_out_done_valid    tk_core   220  900 late}
    {core_out_result*       core_out_result*       tk_core   220  900 late}
  }

  # Refuse budgets that do not compose
  # The driver's latest clock, its part, the wire, the clock allowance and the
  # receiver's part must end by the receiver's earliest clock of the next cycle.
  foreach crossing $crossings {
    lassign $crossing core_port subsys_port driver driver_part receiver_part
    set receiver [expr {$driver eq "tk_core" ? "tk_subsys" : "tk_core"}]
    set total [expr {$insertion($driver,WC,late) + $driver_part + $wire_allowance
                     + $clock_allowance + $receiver_part}]
    set limit [expr {$clock_period - $clock_uncertainty + $insertion($receiver,WC,early)}]
    if {$total > $limit} {
      error "budgets: $core_port ends at $total ps, after the receiver's clock at $limit ps"
    }
  }

  # Set the port delays of one block
  # Both count from the ideal clock edge. An input delay is the driving
  # block's latest register clock, its part, the wire and the clock allowance.
  # An output delay is what is left of the cycle after the block's own latest
  # register clock and its part.
  proc constrain_crossings {block} {
    variable crossings
    variable insertion
    variable clock_period
    variable clock_uncertainty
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
        set max [expr {$clock_period - $clock_uncertainty - $insertion($block,WC,late) - $driver_part}]
        set min [expr {$receiver_min($other) - $clock_allowance - $insertion($other,BC,$hold_clock)}]
        set_output_delay -max $max -clock clk $ports
        set_output_delay -min $min -clock clk $ports
      } else {
        set max [expr {$insertion($other,WC,late) + $driver_part + $wire_allowance + $clock_allowance}]
        set min [expr {$insertion($block,BC,$hold_clock) - $receiver_min($block)}]
        set_input_delay -max $max -clock clk $ports
        set_input_delay -min $min -clock clk $ports
      }
    }
  }
}
