# Tool commands behind the top-level Makefile targets. The Makefile sets BUILDS, TOP,
# FILELIST_<build>, PARAMS_<build>, MACRO_MODELS, CHECKERS and BUILD_DIR.

VERILATOR ?= verilator
SLANG ?= slang
GATESYN ?= gatesyn
NPROC := $(shell nproc)

# lint: warnings are errors, and waivers sit in the RTL next to the line they cover
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --top-module $(TOP)
SLANG_LINT = $(SLANG) --top $(TOP) --error-limit 0 -Werror

lint-%: lint-verilator-% lint-slang-%
	@echo "lint $*: clean"

lint-verilator-%:
	$(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) -f $(FILELIST_$*) -f $(MACRO_MODELS) -f $(CHECKERS)

lint-slang-%:
	$(SLANG_LINT) $(addprefix -G ,$(PARAMS_$*)) -f $(FILELIST_$*) -f $(MACRO_MODELS) -f $(CHECKERS)

# elab: latches, loops, undriven and multiply driven nets are refused
elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches \
	  $(addprefix -G ,$(PARAMS_$*)) $(addprefix --ours ,$(call read_filelist,$(MACRO_MODELS))) \
	  -f $(FILELIST_$*) > $(BUILD_DIR)/elab/$*.log 2>&1 || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@grep -E "WARN|ERROR" $(BUILD_DIR)/elab/$*.log || true
	@echo "elab $*: clean"

# synthesis at the slow corner; worst slack and path go to timing.rpt. The sequencer's modules
# keep their borders, so its state loop is built alone and times the same in every build.
SYNTH_KEEP ?= pho_seq_*

# $(7) names the blocks that keep their ports for the equivalence check by parts
define run_synthesis
	@rm -rf $(2) && mkdir -p $(2)
	SYNTH_TOP="$(1)" SYNTH_OUT="$(2)" SYNTH_SOURCES="$(3)" SYNTH_PARAMS="$(4)" \
	SYNTH_LIBS="$(5)" SYNTH_SDC="$(6)" SYNTH_KEEP="$(SYNTH_KEEP)" SYNTH_BLOCKS="$(7)" \
	SYNTH_DONT_USE="$(ASAP7_DONT_USE)" SYNTH_THREADS="$(NPROC)" \
	  $(GATESYN) tools/synth.tcl > $(2)/synth.log 2>&1 || { tail -40 $(2)/synth.log; exit 1; }
	@sed -n '/^==== worst slack/,/^==== area/p' $(2)/synth.log | sed '$$d' > $(2)/timing.rpt
	@$(PYTHON) tools/synth_summary.py $(2)/synth.log --reset-flops "$(ASAP7_RESET_FLOPS)" \
	  --plain-flops "$(ASAP7_PLAIN_FLOPS)" --tie-cells "$(ASAP7_TIE_CELLS)" > $(2)/summary.rpt; \
	  status=$$?; cat $(2)/summary.rpt; exit $$status
	@echo "netlist $(2)/$(1).v, timing $(2)/timing.rpt, log $(2)/synth.log"
endef

synth-seq-run: asap7-platform
	$(call run_synthesis,$(SEQ_TOP),$(BUILD_DIR)/synth-seq,$(SEQ_SOURCES),,$(SEQ_LIBS),$(SEQ_SDC))

synth-run: asap7-platform
	$(call run_synthesis,$(TOP),$(BUILD_DIR)/synth,$(call read_filelist,$(FILELIST_default)),$(PARAMS_default),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(TRIG_SDC))

synth-trig-only-run: asap7-platform
	$(call run_synthesis,$(TOP),$(BUILD_DIR)/synth-trig-only,$(call read_filelist,$(FILELIST_trig_only)),$(PARAMS_trig_only),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(TRIG_SDC))

synth-4lane-run: asap7-platform
	$(call run_synthesis,$(TOP),$(BUILD_DIR)/synth-4lane,$(call read_filelist,$(FILELIST_4lane)),$(PARAMS_4lane),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(TRIG_SDC),$(EQ_BLOCKS))

synth-unit-%: asap7-platform
	$(call run_synthesis,$(UNIT_TOP_$*),$(BUILD_DIR)/synth-$*,$(UNIT_SOURCES_$*),,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(TRIG_SDC),$(UNIT_BLOCKS_$*))

.PHONY: synth-seq-run synth-run synth-trig-only-run synth-4lane-run

# every tool that the targets above and the test scripts call
POPPY ?= poppy
FLOW_TOOLS = $(VERILATOR) $(SLANG) $(GATESYN) $(POPPY)

check-tools:
	@missing=0; for tool in $(FLOW_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "found $$tool: $$($$tool --version 2>&1 | head -1)"; \
	  else echo "missing $$tool: it must be on PATH"; missing=1; fi; \
	done; exit $$missing

.PHONY: check-tools
