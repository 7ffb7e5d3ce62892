# Repair of the routed block on extracted parasitics

# Repair setup and hold on the routed wires, then route the changes again
# The flow repairs last on global routes, and the detailed routes take up to
# 45 ps more of the slack of the paths through the block's ports.
repair_routed_timing -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -setup_margin 2 -hold_margin 2
