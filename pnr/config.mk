# one setting for every unit; the runner gives the unit through UNIT_* in the environment
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT_MODULE)
export DESIGN_NICKNAME = $(UNIT_NAME)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(UNIT_SDC)

# RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for the steps, fast corner timed beside it
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

export POST_FINAL_REPORT_TCL = $(UNIT_SETTINGS)/final_checks.tcl
