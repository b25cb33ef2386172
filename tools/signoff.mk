# Layout, equivalence and gate-level simulation of the 4-lane build. The layout runs the ASAP7
# flow of OpenROAD-flow-scripts ($(FLOW_HOME)) with laypnr in place of openroad; its settings,
# constraints and report script are in syn/pnr/.

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= 4
EQCHECK_THREADS ?= 2
EQCHECK_BUDGET_S ?= 3600

PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_WORK = $(abspath $(BUILD_DIR)/pnr)
PNR_VARIANT = asap7/pho_trig_4lane/base
NETLIST_SYNTH = $(abspath $(BUILD_DIR)/synth-4lane/$(TOP).v)
NETLIST_ROUTED = $(PNR_WORK)/results/$(PNR_VARIANT)/6_final.v

# $(1) work folder, $(2) netlist, $(3) top, $(4) name of the run
pnr_flow = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(1) FLOW_HOME=$(FLOW_HOME) \
  SYNTH_NETLIST_FILES=$(2) DESIGN_NAME=$(3) DESIGN_NICKNAME=$(4) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) YOSYS_EXE=$$(command -v yosys) NUM_CORES=$(PNR_CORES)
PNR_FLOW = $(call pnr_flow,$(PNR_WORK),$(NETLIST_SYNTH),$(TOP),pho_trig_4lane)

$(NETLIST_SYNTH):
	$(MAKE) synth-4lane

# layout: the whole flow runs anew on each call, from the netlist of synth-4lane
pnr: asap7-platform $(NETLIST_SYNTH)
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: $(LAYPNR) is not on PATH"; exit 1; }
	rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	$(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 || { tail -40 $(PNR_WORK)/flow.log; exit 1; }
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_WORK) $(PNR_VARIANT)

# goes on from the last finished step of the flow, with the netlist it already holds
pnr-resume: asap7-platform
	$(PNR_FLOW) finish -o $(PNR_WORK)/results/$(PNR_VARIANT)/1_2_yosys.v \
	  -o $(PNR_WORK)/results/$(PNR_VARIANT)/1_2_yosys.sdc >> $(PNR_WORK)/flow.log 2>&1 || \
	  { tail -40 $(PNR_WORK)/flow.log; exit 1; }
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_WORK) $(PNR_VARIANT)

# one unit alone from the same configuration and constraints, from the netlist of synth-<unit>
pnr-unit-%: asap7-platform
	@test -f $(BUILD_DIR)/synth-$*/$(UNIT_TOP_$*).v || { echo "pnr-unit-$*: run make synth-$* first"; exit 1; }
	rm -rf $(BUILD_DIR)/pnr-$* && mkdir -p $(BUILD_DIR)/pnr-$*
	$(call pnr_flow,$(abspath $(BUILD_DIR)/pnr-$*),$(abspath $(BUILD_DIR)/synth-$*/$(UNIT_TOP_$*).v),$(UNIT_TOP_$*),$*) \
	  finish > $(BUILD_DIR)/pnr-$*/flow.log 2>&1 || { tail -40 $(BUILD_DIR)/pnr-$*/flow.log; exit 1; }
	$(PYTHON) syn/pnr/pnr_report.py $(BUILD_DIR)/pnr-$* asap7/$*/base

# figures of the last layout, without running it again
pnr-report:
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_WORK) $(PNR_VARIANT)

# equivalence: the RTL as gatesyn's word-level reference against each netlist, with the macros as
# library cells compared at their pins and the synthesis stages as hints
EQ_WORK = $(abspath $(BUILD_DIR)/eqcheck)
EQ_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
comma = ,

# the RAM wrapper reads past the end of its row array when it has one row (the reference's x
# findings), so an x of the reference may take any value; $(1) is the top
define eqcheck_lines
input_paths:
  - ["ref/ref.v", "ref/ref.v.boxes"]
  - ["net/$(1).v", "ref/ref.v.boxes"]
verilog_design1_top: "$(1)"
verilog_design2_top: "$(1)"
liberty_files: [$(subst $() ,$(comma) ,$(foreach lib,$(EQ_LIBS),"$(lib)"))]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ["clk"]
hints: ["net/stages"]
threads: $(EQCHECK_THREADS)
budget_wall_s: $(EQCHECK_BUDGET_S)
report_json: "report.json"
log_file: "eqcheck.log"
endef
define newline


endef
eqcheck_job = $(subst $(newline),\n,$(eqcheck_lines))\n

# $(1) reference folder, $(2) top, $(3) sources (words for gatesyn)
define write_reference
	rm -rf $(1) && mkdir -p $(1)
	$(GATESYN) ref --top $(2) $(addprefix --lib ,$(EQ_LIBS)) --ignore-assertions \
	  --findings $(1)/findings.txt -o $(1)/ref.v $(3) > $(1)/ref.log 2>&1 || { cat $(1)/ref.log; exit 1; }
endef

# $(1) run name, $(2) top, $(3) netlist, $(4) synthesis folder with its stages, $(5) reference
# folder; eqcheck refuses inputs in its own folder, so they lie one folder below
define run_eqcheck
	rm -rf $(EQ_WORK)/$(1) && mkdir -p $(EQ_WORK)/$(1)/net
	cp -r $(5) $(EQ_WORK)/$(1)/ref
	cp $(3) $(EQ_WORK)/$(1)/net/$(2).v
	cp -r $(4)/stages $(EQ_WORK)/$(1)/net/stages
	printf '$(call eqcheck_job,$(2))' > $(EQ_WORK)/$(1)/job.yaml
	cd $(EQ_WORK)/$(1) && $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  grep -E "Verdict" run.log | tail -1; \
	  if [ $$status -ne 0 ]; then echo "eqcheck $(1): not proved (exit $$status), see $(EQ_WORK)/$(1)/run.log"; exit 1; fi
	@echo "eqcheck $(1): proved equal to the RTL"
endef

eqcheck-reference: asap7-platform
	$(call write_reference,$(EQ_WORK)/ref,$(TOP),$(addprefix -G ,$(PARAMS_4lane)) -f $(FILELIST_4lane))

eqcheck-synth: eqcheck-reference $(NETLIST_SYNTH)
	$(call run_eqcheck,synth,$(TOP),$(NETLIST_SYNTH),$(dir $(NETLIST_SYNTH)),$(EQ_WORK)/ref)

# the routed netlist keeps the registers of the synthesized one, so the same stages guide it
eqcheck-routed: eqcheck-reference
	@test -f $(NETLIST_ROUTED) || { echo "eqcheck-routed: no routed netlist, run make pnr first"; exit 1; }
	$(call run_eqcheck,routed,$(TOP),$(NETLIST_ROUTED),$(dir $(NETLIST_SYNTH)),$(EQ_WORK)/ref)

# one unit alone, against the netlist of synth-<unit>
eqcheck-unit-%: asap7-platform
	@test -f $(BUILD_DIR)/synth-$*/$(UNIT_TOP_$*).v || { echo "eqcheck-unit-$*: run make synth-$* first"; exit 1; }
	$(call write_reference,$(EQ_WORK)/ref-$*,$(UNIT_TOP_$*),$(UNIT_SOURCES_$*))
	$(call run_eqcheck,unit-$*,$(UNIT_TOP_$*),$(abspath $(BUILD_DIR)/synth-$*/$(UNIT_TOP_$*).v),$(abspath $(BUILD_DIR)/synth-$*),$(EQ_WORK)/ref-$*)

eqcheck: eqcheck-synth eqcheck-routed

# gate-level simulation: the routed netlist, else the synthesized one, from unknown values with the
# platform's cell models and no timing, under the 4-lane top testbench
POPPY_GLS_TESTS ?= smoke capture_bresp
GLS_WORK = $(abspath $(BUILD_DIR)/gls)
GLS_CELLS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_SOURCES = rtl/pho_pkg.sv rtl/pho_regs_pkg.sv $(GLS_CELLS) $(call read_filelist,$(MACRO_MODELS)) \
  $(GLS_WORK)/pho_trig_netlist.v dv/gls/pho_trig_gls_top.sv dv/top/tb_top.sv

gls: asap7-platform $(NETLIST_SYNTH)
	@mkdir -p $(GLS_WORK)
	@if [ -f $(NETLIST_ROUTED) ]; then netlist=$(NETLIST_ROUTED); else netlist=$(NETLIST_SYNTH); \
	  echo "gls: no routed netlist, so the synthesized one is simulated"; fi; \
	  echo "gls: $$netlist"; \
	  sed 's/^module $(TOP)(/module pho_trig_netlist(/' $$netlist > $(GLS_WORK)/pho_trig_netlist.v
	@status=0; for test in $(POPPY_GLS_TESTS); do \
	  $(POPPY) sim --top tb_top_lanes4 --seed 1 --timescale 1ns/1ps -nospecify --cache $(GLS_WORK)/cache \
	    +incdir+dv/model +incdir+dv/top $(GLS_SOURCES) +seed=1 +test=$$test > $(GLS_WORK)/$$test.log 2>&1; \
	  result=$$?; \
	  if [ $$result -eq 0 ] && grep -q "^TEST PASSED" $(GLS_WORK)/$$test.log; then echo "gls $$test: passed"; \
	  else echo "gls $$test: FAILED (exit $$result), see $(GLS_WORK)/$$test.log"; status=1; fi; \
	done; exit $$status

FLOW_TOOLS += $(LAYPNR) $(EQCHECK)

.PHONY: pnr pnr-resume pnr-report eqcheck eqcheck-reference eqcheck-synth eqcheck-routed gls
