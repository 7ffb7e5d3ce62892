# tk_subsys layout

export TK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM         = asap7
export DESIGN_NAME      = tk_subsys
export DESIGN_NICKNAME  = tk_subsys

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(TK_ROOT)/build/synth/tk_subsys/tk_subsys.v
export SDC_FILE            = $(TK_ROOT)/pnr/tk_subsys/tk_subsys.sdc

# Keep the units as levels of the netlist, so that the routed block can be
# proved unit by unit
export OPENROAD_HIERARCHICAL = 1

# Memory macros
# fakeram_256x128: the eight soft-bit banks of tk_llrbuf
# fakeram7_256x256: the result store of tk_out
# fakeram_256x64: the attempt memory of tk_sched and the set cache of tk_fset
# The macros have one Liberty view, which serves both corners.
MACROS = fakeram_256x128 fakeram7_256x256 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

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
export CORE_UTILIZATION       = 45
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.05

# Repair hold with a margin
# The crossings into tk_core see that block's late clock at BC, and the
# paths to the ports lose up to 45 ps of hold to the routed wires, which the
# repair after routing then takes back.
export HOLD_SLACK_MARGIN = 40

# Hooks
export PRE_CTS_TCL           = $(TK_ROOT)/pnr/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(TK_ROOT)/pnr/final_figures.tcl
