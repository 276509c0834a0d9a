# The build's top module, its nickname and the netlist are passed in by make.
PNR_SCRIPTS            := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM         = asap7
export DESIGN_NAME     ?= mrw_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE        ?= $(abspath $(PNR_SCRIPTS)/../syn/mrw_top.sdc)
export VERILOG_FILES   ?= $(SYNTH_NETLIST_FILES)

# CORNERS
# WC is SS at 0.63 V and 100 C, BC is FF at 0.77 V and 0 C, and both are timed for
# setup and hold. The macro has one Liberty view, which both corners read.
export CORNER          = WC
export CORNERS         = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x32.lib
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# REPAIR
# Hold is repaired to 10 ps, because extraction after routing and the open timer's
# second opinion took up to 5 ps from the margin of the last repair.
export HOLD_SLACK_MARGIN = 10

# HOOKS
# The reset nets get their buffers in the resize step after global placement. Up to
# then the recovery and removal checks see one unbuffered net with thousands of
# loads, so floorplan and global placement time data pins only. The checks are
# turned on again before each of these steps ends, because the floorplan writes the
# setting into the SDC that every later step reads.
export PRE_FLOORPLAN_TCL      = $(PNR_SCRIPTS)/data_pins_only.tcl
export POST_FLOORPLAN_TCL     = $(PNR_SCRIPTS)/all_pins.tcl
export PRE_GLOBAL_PLACE_TCL   = $(PNR_SCRIPTS)/data_pins_only.tcl
export POST_GLOBAL_PLACE_TCL  = $(PNR_SCRIPTS)/all_pins.tcl
export POST_FINAL_REPORT_TCL  = $(PNR_SCRIPTS)/final_figures.tcl
