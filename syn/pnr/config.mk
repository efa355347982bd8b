# Layout of one Cayambe-SDFEC unit from its synthesis netlist, ASAP7
#
# The Makefile sets PNR_UNIT, PNR_NETLIST and PNR_WORK for each unit.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export WORK_HOME = $(PNR_WORK)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_CONFIG_DIR)/cyb_unit.sdc

# Corners
#
# Repairs aim at the slow corner. Hold is repaired at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),50)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = $(or $(PNR_DENSITY),0.60)
export MACRO_PLACE_HALO = 2 2

# Units with thousands of ports take a pin on every track rather than every
# second one, so that the die need not grow for its pins alone.
ifneq ($(PNR_DENSE_PINS),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export GDS_ALLOW_EMPTY = fake.*

# Hold repair works on estimated wires, and the routed extraction takes a
# few ps off some port paths (2.5 ps at most on the egress), so we ask for
# 10 ps in hand.
export HOLD_SLACK_MARGIN = 10

# Resets are timed from placement on.
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)/time_resets.tcl

# Per-corner sign-off report
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl
