export PLATFORM    = asap7
export DESIGN_NAME = beq_top

BEQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# NETLIST AND CONSTRAINTS
# The synthesized 16-lane netlist comes in as SYNTH_NETLIST_FILES from the Makefile.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(BEQ_ROOT)/syn/beq_top.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.62

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(BEQ_ROOT)/pnr/signoff.tcl
