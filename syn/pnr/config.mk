# 4-lane build, or one unit alone, in the ASAP7 flow from the netlist given by SYNTH_NETLIST_FILES
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= pho_trig_top
export DESIGN_NICKNAME ?= pho_trig_4lane
export SDC_FILE = $(PNR_DIR)pho_trig.sdc

# setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the RAM wrappers
PNR_MACROS = fakeregfile_128x64 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# macros in back-to-back pairs with their pins toward channels of rows (see the script), and rows
# kept 2 um off every macro edge for the ways into the pins
export MACRO_PLACEMENT_TCL = $(PNR_DIR)macro_place.tcl
export MACRO_PLACE_HALO = 2 2
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# floorplan; the dictionary alone keeps the die of the 4-lane build, whose left edge its macros
# fill from bottom to top
ifeq ($(DESIGN_NAME),pho_dict_top)
export DIE_AREA = 0 0 531.963 531.963
export CORE_AREA = 2.052 2.16 529.956 529.74
else ifeq ($(DESIGN_NAME),pho_capture_top)
# the capture unit alone has 16 lanes, whose 16 buffer macros stand in one row under the top edge,
# so its core is wide and low
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 0.4
export CORE_MARGIN = 2
else ifeq ($(DESIGN_NAME),pho_dict_insert)
# the insert engine alone is little more than its four pairs of table stacks, which need a core
# about 180 um wide and 125 um high
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 0.7
export CORE_MARGIN = 2
else
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.60

# no ports on the edges beside the dictionary's macros, whose logic has no port
export PLACE_PINS_ARGS = -exclude left:* -exclude bottom:0-200

# the synchronized reset has no buffer tree until placement repairs it, so recovery and
# removal are left out of the steps before that
export PRE_FLOORPLAN_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_DIR)data_pins_only.tcl

# hold repair with a higher buffer cap after the clock tree
export POST_CTS_TCL = $(PNR_DIR)hold_repair.tcl

# per-corner figures for the report script
export POST_FINAL_REPORT_TCL = $(PNR_DIR)corner_figures.tcl
