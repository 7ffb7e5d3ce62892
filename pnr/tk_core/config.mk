# tk_core layout

export TK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM         = asap7
export DESIGN_NAME      = tk_core
export DESIGN_NICKNAME  = tk_core

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(TK_ROOT)/build/synth/tk_core/tk_core.v
export SDC_FILE            = $(TK_ROOT)/pnr/tk_core/tk_core.sdc

# Cells barred from the layout
# The platform's list less ICG*, so that the clock gates of the RTL can be
# sized and the clock tree built through them. The platform sets its list
# after this file is read, hence the override.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# Corners
# WC is SS, 0.63 V, 100 C and BC is FF, 0.77 V, 25 C. Setup and hold are judged at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION       = 55
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.05

# Repair setup with a margin
# The port paths of the core carry hold buffers for their minimum input
# delays, and the detailed routes take about 30 ps more of their slack than
# the global routes on which the flow last repairs, so the repair aims for
# 40 ps.
export SETUP_SLACK_MARGIN = 40

# Hooks
export PRE_CTS_TCL           = $(TK_ROOT)/pnr/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(TK_ROOT)/pnr/final_figures.tcl

export GDS_ALLOW_EMPTY = fake.*
