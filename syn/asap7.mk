# ASAP7 slow corner (WC), RVT cells
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# macro libraries come after the cells, because the first library sets the time unit
ASAP7_MACRO_LIBS = \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x32.lib \
  $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib

ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
