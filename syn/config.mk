# Balchik-TOE layout settings for OpenROAD-flow-scripts on ASAP7
#
# DESIGN_NAME picks the block: bk_toe, or one unit for a layout unit by unit.
# SYNTH_NETLIST_FILES may name a netlist that synthesis has already written.

BK_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
BK_ROOT ?= $(abspath $(BK_SYN_DIR)..)

export PLATFORM = asap7
export DESIGN_NAME ?= bk_toe
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(sort $(wildcard $(BK_ROOT)/rtl/bk_*.v))
export VERILOG_INCLUDE_DIRS = $(BK_ROOT)/rtl/include
export SDC_FILE = $(BK_ROOT)/syn/bk_toe.sdc

# Memory macros behind the RAM wrappers, at both corners. The register files
# take views written into the work folder with their M4 obstruction widened
# over the pin strip (syn/pnr/macro_lef.py).
BK_MACRO_LEF_DIR := $(abspath $(or $(WORK_HOME),.))/macro_lef
BK_MACRO_LEF_LOG := $(shell python3 $(BK_ROOT)/syn/pnr/macro_lef.py $(FLOW_HOME)/platforms/asap7/lef $(BK_MACRO_LEF_DIR))
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef)) $(sort $(wildcard $(BK_MACRO_LEF_DIR)/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*

# Keep 6 um clear beside each macro, because the macro placer packs macros as
# close as the halo and the router cannot reach M4 pins that face a neighbour
# 2 um away
export MACRO_PLACE_HALO = 6 6

# Slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Units have thousands of ports, so pins take every track of two layers each way
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export HOLD_SLACK_MARGIN ?= 10

# Delay cell of syn/pnr/hold_repair.tcl and its delay at each corner (ps), as
# the platform's tables give it for a light load
export BK_INPUT_HOLD_CELL = HB4xp67_ASAP7_75t_R
export BK_INPUT_HOLD_DELAYS = WC 72 BC 36

# Pad inputs 20 ps past the hold margin, so that the wires of global routing
# do not send the repair back to the registers' own pins
export BK_INPUT_HOLD_EXTRA = 20

# Leave 150 ps of setup slack on each padded input's own paths, for the
# estimate of the wires and the spread of the cell's delay
export BK_INPUT_SETUP_KEEP = 150

# Let the repair behind the hook add up to 60 percent of the cells as buffers,
# because the stock limit of 20 percent stopped bk_con with inputs short
export BK_HOLD_BUFFER_PERCENT = 60

# Settings of syn/pnr/early_clocks.tcl, a hook before clock tree synthesis
# that a unit can take as its PRE_CTS_TCL. It brings the clock 250 ps early to
# the registers whose output paths would miss behind a tree of 470 ps, where
# their inputs keep 100 ps of setup slack, on cores of 200 um and more.
export BK_OUTPUT_CLOCK_EARLY = 250
export BK_OUTPUT_CLOCK_MIN_CORE = 200
export BK_OUTPUT_SETUP_KEEP = 100
export BK_OUTPUT_TREE_LATENCY = 470

# Clear pins untimed before placement, and sign-off figures at each corner
export PRE_FLOORPLAN_TCL = $(BK_ROOT)/syn/pnr/data_pins.tcl
export PRE_CTS_TCL = $(BK_ROOT)/syn/pnr/all_pins.tcl
export POST_FINAL_REPORT_TCL = $(BK_ROOT)/syn/pnr/corners.tcl

# Settings of one unit, where it needs its own
-include $(BK_ROOT)/syn/pnr/$(DESIGN_NAME).mk
