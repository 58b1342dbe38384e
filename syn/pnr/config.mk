# DESIGN
# PNR_TOP, PNR_NAME and PNR_NETLIST come from the Makefile.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)

PNR_HOME := $(dir $(lastword $(MAKEFILE_LIST)))
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)hh_top.sdc

# REORDER-BUFFER MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# REPAIR
# Once the tree is built the port delays count from its earliest and latest
# registers at each corner. The hook that sets them also runs the repair after
# clock tree synthesis, so the flow's own repair of that step is off.
export SKIP_CTS_REPAIR_TIMING ?= 1
export POST_CTS_TCL ?= $(PNR_HOME)cts_ports.tcl
export HOLD_SLACK_MARGIN ?= 20

# The routed wires are faster than the estimate at BC, so hold is repaired
# once more on them.
export POST_DETAIL_ROUTE_TCL ?= $(PNR_HOME)route_hold.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_HOME)signoff.tcl
