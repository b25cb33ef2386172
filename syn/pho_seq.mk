# sequencer synthesized alone, before integration
SEQ_TOP = pho_seq_top
SEQ_SOURCES = rtl/pho_pkg.sv $(sort $(wildcard rtl/pho_seq_*.sv)) rtl/pho_ram_1r1w.sv rtl/pho_ram_1p.sv
SEQ_SDC = syn/pho_seq.sdc
SEQ_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
