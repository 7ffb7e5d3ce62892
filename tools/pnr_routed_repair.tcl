# Repair of the routed block on extracted parasitics

# Repair setup and hold on the routed wires, then route the changes again
# The wires that detailed routing lays differ from the global routes that the
# last repair timed: the port paths of the blocks lost 30 to 45 ps there. The
# small margins keep the slack that the final extraction confirms.
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -setup_margin 2 -hold_margin 2
