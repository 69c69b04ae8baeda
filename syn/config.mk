# Layout of one unit on ASAP7. The make target passes UNIT, UNIT_TOP, UNIT_NETLIST,
# UNIT_UTILIZATION and SYN_DIR.
include $(SYN_DIR)/macros.mk

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT_TOP)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE            = $(SYN_DIR)/constraints.sdc

# MEMORY MACROS
export ADDITIONAL_LEFS  = $(foreach m,$(RAM_MACROS),$(wildcard $(FLOW_HOME)/platforms/asap7/lef/$(m).lef))
export ADDITIONAL_LIBS  = $(foreach m,$(RAM_MACROS),$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib))
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY  = fake.*

# M5 is kept off the macros' pin edges, see the hook
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/macro_pins.tcl

# Reset paths are timed from the clock tree on, see the hook and the SDC
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl

# Hold at the ports is repaired past the default buffer cap, see the hook
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  = $(UNIT_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# TIMING REPAIR
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 20

# REPORTS
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/report_corners.tcl
