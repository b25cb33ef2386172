# one part of the 4-lane build in the ASAP7 flow, from the netlist given by SYNTH_NETLIST_FILES
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export SDC_FILE = $(PNR_DIR)pho_trig.sdc

# setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC

# The block's own ports that a part takes straight from the top's pins, by the part's port names.
# The constraints time these from the clk port, as the specification gives the block's ports, and
# every other port from the clock at one of the part's own flops. syn/pnr/block_ports.py checks the
# lists against the connections of rtl/pho_trig_top.sv before each layout; a part without a line
# takes no block port.
PNR_BLOCK_PORTS_pho_sync_reset = rst_n
PNR_BLOCK_PORTS_pho_lane_ingress = phy_ingress_data phy_ingress_valid
PNR_BLOCK_PORTS_pho_trig_io = xtrig_io_in io_out_valid io_out_offset io_out_timestamp io_out_group
PNR_BLOCK_PORTS_pho_xlink = sync_xlink_pulse peer_xlink_message xlink_peer_message
PNR_BLOCK_PORTS_pho_regs = psel penable pwrite paddr pwdata pstrb pprot prdata pready pslverr irq
PNR_BLOCK_PORTS_pho_capture_top = m_axi_awvalid m_axi_awready m_axi_awid m_axi_awaddr m_axi_awlen \
  m_axi_awsize m_axi_awburst m_axi_awlock m_axi_awcache m_axi_awprot m_axi_wvalid m_axi_wready \
  m_axi_wdata m_axi_wstrb m_axi_wlast m_axi_bvalid m_axi_bready m_axi_bid m_axi_bresp
export PNR_BLOCK_PORTS = $(PNR_BLOCK_PORTS_$(DESIGN_NAME))

# RAM macros of the RAM wrappers
PNR_MACROS = fakeregfile_128x64 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# rows kept 2 um off every macro edge for the ways into the pins
export MACRO_PLACE_HALO = 2 2
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Ports may take every M4 and M5 track at the edge, because several parts have more ports than
# the edges of their cores hold at the default spacing of two tracks.
PART_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

export PLACE_DENSITY = 0.60
export PLACE_PINS_ARGS = $(PART_PINS_ARGS)

# floorplans of the parts whose size or macros need their own
PART_UTILIZATION = 45
ifeq ($(DESIGN_NAME),pho_regs)
# the register file has 15,700 ports on 4,760 um2 of cells, so its edges set the core size
PART_UTILIZATION = 9
else ifeq ($(DESIGN_NAME),pho_event_merge)
# the event merge has 8,487 ports on 2,868 um2 of cells, which need a die edge of 408 um or more
PART_UTILIZATION = 25
endif

ifeq ($(DESIGN_NAME),pho_dict_top)
# The dictionary keeps the die of the whole 4-lane build. Its register files are placed by
# macro_place.tcl in pairs along the left edge, and its ports stay off the edges beside them.
# Its ports keep the default spacing of two tracks, because on every track they crowded the top
# edge above the macro column and left violations there.
export DIE_AREA = 0 0 531.963 531.963
export CORE_AREA = 2.052 2.16 529.956 529.74
export MACRO_PLACEMENT_TCL = $(PNR_DIR)macro_place.tcl
export PLACE_PINS_ARGS = -exclude left:* -exclude bottom:0-200
else ifeq ($(DESIGN_NAME),pho_sync_reset)
# the reset synchronizer's five cells give a core of 1 um, too narrow for the M6 straps of the
# supply grid, so its core is two grid periods wide
export DIE_AREA = 0 0 15.12 15.12
export CORE_AREA = 2.16 2.16 12.96 12.96
else
export CORE_UTILIZATION = $(PART_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif

# the synchronized reset has no buffer tree until placement repairs it, so recovery and
# removal are left out of the steps before that
export PRE_FLOORPLAN_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_DIR)data_pins_only.tcl

# hold repaired with a few picoseconds to spare, so that routing cannot leave the last ones negative
export HOLD_SLACK_MARGIN = 5

# The detailed route took up to 13 ps of hold slack off port paths in the sequencer (the long net of
# an input buffer) and 6 ps in the event merge (the port net before its hold buffer), where the
# estimates after the global route overstate the wire, so these two keep more in hand.
ifneq ($(filter $(DESIGN_NAME),pho_seq_top pho_event_merge),)
export HOLD_SLACK_MARGIN = 15
endif

# per-corner figures for the report script
export POST_FINAL_REPORT_TCL = $(PNR_DIR)corner_figures.tcl
