# UNIT
# PNR_UNIT, PNR_TOP, PNR_NETLIST and PNR_ROOT come from the make include.

export PLATFORM = asap7
export DESIGN_NICKNAME = $(PNR_UNIT)
export DESIGN_NAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/wg_top.sdc

# Ports count from a leaf of the design's own clock tree, by the rule of the
# constraints, in every unit and top alike.
export WG_PORT_CLOCK = tree

# RESET
# A unit's rst_ni comes from the reset synchronizer on clk_i and is timed
# like any other input. A job whose rst_ni is the synchronizer's own input
# sets WG_RESET_INPUT to async, and a job with no timed reset pin says so
# with PNR_RESET_CHECKS set to none.

export WG_RESET_INPUT ?= synchronized
export PNR_RESET_CHECKS ?= timed

# CORNERS
# Setup is closed at the slow corner and hold at the fast one. The fakeram
# models have one corner only, so both corners read the same macro files.

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every fakeram master that the netlist instantiates.

PNR_MACRO_DIR = $(FLOW_HOME)/platforms/asap7
PNR_MACROS := $(sort $(shell grep -oE '^[[:space:]]*fake(ram|regfile)[0-9a-z_]+' $(PNR_NETLIST) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PNR_MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_MACRO_DIR)/lib/NLDM/$(macro).lib)

# FLOORPLAN AND PLACEMENT
# Defaults, which pnr/units/<unit>.mk overrides.

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 6 6
export TNS_END_PERCENT ?= 100

# PINS
# The calendar and the CAN key builder have over 10,000 port bits, more
# than one layer pair at every second track holds, so pins take every track
# on two layer pairs.

export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# HOLD
# A little hold margin covers the change from estimated to extracted wires.
export HOLD_SLACK_MARGIN ?= 5
export POST_CTS_TCL = $(PNR_ROOT)/pnr/hold.tcl

include $(PNR_ROOT)/pnr/units/$(PNR_UNIT).mk
