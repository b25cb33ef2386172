# units synthesized alone at the slow corner before integration, with the top's constraints
# unless a unit names its own
UNITS_ALONE := deskew group dict dict-insert capture ingress lane-match merge regs trig-io sync-reset prbs \
  xlink

UNIT_TOP_deskew = pho_deskew_top
UNIT_SOURCES_deskew = rtl/pho_pkg.sv $(sort $(wildcard rtl/pho_deskew_*.sv))

UNIT_TOP_group = pho_group_match_top
UNIT_SOURCES_group = rtl/pho_pkg.sv rtl/pho_destripe.sv $(sort $(wildcard rtl/pho_group_match*.sv))

UNIT_TOP_dict = pho_dict_top
UNIT_SOURCES_dict = rtl/pho_pkg.sv rtl/pho_ram_1r1w.sv rtl/pho_ram_1p.sv $(sort $(wildcard rtl/pho_dict_*.sv))

UNIT_TOP_dict-insert = pho_dict_insert
UNIT_SOURCES_dict-insert = rtl/pho_pkg.sv rtl/pho_ram_1p.sv rtl/pho_dict_hash.sv $(sort $(wildcard rtl/pho_dict_insert*.sv))

UNIT_TOP_capture = pho_capture_top
UNIT_SOURCES_capture = rtl/pho_pkg.sv rtl/pho_ram_1p.sv $(sort $(wildcard rtl/pho_capture*.sv)) $(sort $(wildcard rtl/pho_axi_dma*.sv))

UNIT_TOP_ingress = pho_lane_ingress
UNIT_SOURCES_ingress = rtl/pho_pkg.sv rtl/pho_lane_ingress.sv

UNIT_TOP_lane-match = pho_lane_match_array
UNIT_SOURCES_lane-match = rtl/pho_pkg.sv rtl/pho_lane_match_array.sv rtl/pho_lane_match.sv

UNIT_TOP_merge = pho_event_merge
UNIT_SOURCES_merge = rtl/pho_pkg.sv $(sort $(wildcard rtl/pho_event_merge*.sv))

UNIT_TOP_regs = pho_regs
UNIT_SOURCES_regs = rtl/pho_pkg.sv rtl/pho_regs_pkg.sv $(sort $(filter-out rtl/pho_regs_pkg.sv,$(wildcard rtl/pho_regs_*.sv))) rtl/pho_regs.sv

UNIT_TOP_trig-io = pho_trig_io
UNIT_SOURCES_trig-io = rtl/pho_pkg.sv rtl/pho_trig_io.sv

UNIT_TOP_sync-reset = pho_sync_reset
UNIT_SOURCES_sync-reset = rtl/pho_sync_reset.sv

UNIT_TOP_prbs = pho_prbs_checker
UNIT_SOURCES_prbs = rtl/pho_pkg.sv rtl/pho_prbs_counters.sv rtl/pho_prbs_checker.sv

UNIT_TOP_xlink = pho_xlink
UNIT_SOURCES_xlink = rtl/pho_pkg.sv rtl/pho_xlink_ring.sv rtl/pho_xlink.sv

# the sequencer takes its netlist from synth-seq, which has its own constraints, and is laid out
# and proved as a unit
UNIT_TOP_seq = $(SEQ_TOP)
UNIT_SOURCES_seq = $(SEQ_SOURCES)

# the deskew unit alone takes its inputs from flops, as in the top (see its constraints)
UNIT_SDC_deskew = syn/pho_deskew.sdc
synth-unit-deskew: TRIG_SDC = $(UNIT_SDC_deskew)

# blocks of the top that the 4-lane synthesis keeps with the ports of their text, so that the
# equivalence check proves each alone and the top's own logic around them; those of
# EQ_BLOCKS_LANES take the build's lane count
EQ_BLOCKS = pho_sync_reset pho_lane_ingress pho_prbs_checker pho_deskew_top pho_lane_match_array pho_group_match_top \
  pho_dict_top pho_event_merge pho_seq_top pho_trig_io pho_regs pho_capture_top pho_xlink
EQ_BLOCKS_LANES = pho_deskew_top pho_lane_match_array pho_group_match_top pho_event_merge pho_regs \
  pho_capture_top

# parts of the layout, one block of EQ_BLOCKS each, largest first
PNR_PARTS = pho_seq_top pho_lane_match_array pho_deskew_top pho_regs pho_group_match_top pho_dict_top \
  pho_event_merge pho_capture_top pho_xlink pho_trig_io pho_prbs_checker pho_lane_ingress pho_sync_reset
