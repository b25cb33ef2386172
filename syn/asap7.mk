# ASAP7 slow corner (WC), RVT cells, from the platform of OpenROAD-flow-scripts in $(FLOW_HOME)

# the includes define targets ahead of the Makefile's own, so the default goal is named
.DEFAULT_GOAL := all
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# macro libraries come after the cells, because the first library sets the time unit
ASAP7_MACROS = fakeregfile_128x64 fakeram7_256x32 fakeram7_2048x39
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# every target that reads the platform depends on this one
asap7-platform:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: it must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@test -d "$(ASAP7_DIR)" || { echo "FLOW_HOME=$(FLOW_HOME) holds no platforms/asap7"; exit 1; }

.PHONY: asap7-platform

# flops with and without an asynchronous reset, and constant cells, as the synthesis report counts them
ASAP7_RESET_FLOPS = DFFASRHQN*
ASAP7_PLAIN_FLOPS = DFFHQ* DFFLQ*
ASAP7_TIE_CELLS = TIEHI* TIELO*
