# Port budgets between tk_core and tk_subsys
# Times in ps. Read by each block's layout constraints and by the timing of
# tk_top.

namespace eval budget {
  variable clock_period      1667
  variable clock_uncertainty 50
  variable wire_allowance    100
  variable clock_allowance   50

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
  # receiver part, the receiver's clock for hold and its least part at BC
  # Both parts of a crossing count from one clock point, the driving block's
  # latest register clock at WC. The driver must reach its port within its
  # part, and the receiver gets what is left of the cycle after the driver's
  # part, the wire and the clock allowance, up to its own earliest register
  # clock. The receiver's part is the least of that which it needs.
  # The core's clock tree runs about 290 ps later than the subsystem's, so a
  # crossing into a core has that much more time and a crossing out of a core
  # that much less. The core's outputs leave registers, and their cycle is
  # shared between the two blocks from what remains.
  # The channel-buffer and set-image writes leave flip-flops in tk_subsys and
  # reach its ports through nothing but hold buffers, while in tk_core they
  # fan out to a row decode into register and gate enables, and a set-image
  # word written in a start cycle feeds the walk's first-column lookup, so the
  # core gets the larger part. The reset leaves the
  # synchronizer at the root of the subsystem's own reset tree and reaches its
  # port through that tree, so it gives the subsystem 120 ps more than the
  # writes. The start strobe is one compare deep in tk_subsys and loads the
  # attempt state and next-operation decodes of every unit of tk_core, so it
  # gives the core 70 ps more than the job word.
  # The attempt-pending flag and the gate test enable leave flip-flops of their
  # own and end at the enable of a clock gate, which is checked at the gate's
  # clock pin, ahead of the clock at the core's flip-flops. The test enable
  # also fans out to every gate of the core. Both give the core 60 ps more
  # than the writes.
  #
  # Hold at BC counts from the receiver's clock: its latest register clock
  # (late), or its earliest (early) for a crossing that ends at clock-gate
  # enables, which sit at the top of its clock tree. The driver is held to
  # reach its port no earlier than that clock, less the receiver's least part,
  # plus the clock allowance. The receiver takes that time, less the clock
  # allowance again, as its least input delay, so the top-level wire may be
  # short enough to count as none. The core's clock is the later one at BC
  # too, so the core keeps part of the hold delay that its clock calls for:
  # 110 ps on the channel-buffer data, whose setup paths in the core are
  # short, 90 ps on the set-image data, 80 ps on the write strobes and
  # addresses and 65 ps on every other input.
  variable crossings {
    {rst_n                  rst_sync_n             tk_subsys 520  987 late   65}
    {flush                  regs_all_flush         tk_subsys 440 1067 late   65}
    {sched_core_start_valid sched_core_start_valid tk_subsys 570  937 late   65}
    {sched_core_job*        sched_core_job*        tk_subsys 640  867 late   65}
    {{rrec_core_wr_valid* rrec_core_wr_row*}
                            {rrec_core_wr_valid* rrec_core_wr_row*}
                                                   tk_subsys 400 1107 late   80}
    {rrec_core_wr_data*     rrec_core_wr_data*     tk_subsys 400 1107 late  110}
    {{fset_core_wr_valid* fset_core_wr_addr*}
                            {fset_core_wr_valid* fset_core_wr_addr*}
                                                   tk_subsys 400 1107 late   80}
    {fset_core_wr_data*     fset_core_wr_data*     tk_subsys 400 1107 late   90}
    {sched_core_pending     sched_core_pending     tk_subsys 340 1167 early  65}
    {regs_core_gate_test    regs_core_gate_test    tk_subsys 340 1167 early  65}
    {core_sched_start_ready core_sched_start_ready tk_core   220  900 late   25}
    {core_sched_busy        core_sched_busy        tk_core   220  900 late   25}
    {core_out_done_valid    core_out_done_valid    tk_core   220  900 late   25}
    {core_out_result*       core_out_result*       tk_core   220  900 late   25}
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
    set other [expr {$block eq "tk_core" ? "tk_subsys" : "tk_core"}]
    foreach crossing $crossings {
      lassign $crossing core_port subsys_port driver driver_part receiver_part hold_clock \
        receiver_min
      set ports [get_ports [expr {$block eq "tk_core" ? $core_port : $subsys_port}]]
      if {[llength $ports] == 0} {
        error "budgets: no port $core_port / $subsys_port in $block"
      }
      if {$driver eq $block} {
        set max [expr {$clock_period - $clock_uncertainty - $insertion($block,WC,late) - $driver_part}]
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
