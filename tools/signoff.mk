# Layout, equivalence and gate-level simulation of the 4-lane build. The layout runs the ASAP7
# flow of OpenROAD-flow-scripts ($(FLOW_HOME)) with laypnr in place of openroad; its settings,
# constraints and report script are in syn/pnr/.

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_CORES ?= $(NPROC)
EQCHECK_THREADS ?= 2
EQCHECK_BUDGET_S ?= 3600

PNR_CONFIG = $(abspath syn/pnr/config.mk)
NETLIST_SYNTH = $(abspath $(BUILD_DIR)/synth-4lane/$(TOP).v)

# $(1) work folder, $(2) netlist, $(3) top, $(4) name of the run. The flow's steps run one at a
# time (-j1) also under make pnr with PNR_JOBS, because its Makefile makes some files as a side
# effect of others and fails under parallel jobs.
pnr_flow = $(MAKE) -j1 --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(1) FLOW_HOME=$(FLOW_HOME) \
  SYNTH_NETLIST_FILES=$(2) DESIGN_NAME=$(3) DESIGN_NICKNAME=$(4) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) YOSYS_EXE=$$(command -v yosys) NUM_CORES=$(PNR_CORES)

$(NETLIST_SYNTH):
	$(MAKE) synth-4lane

# every part is a block of EQ_BLOCKS cut from the 4-lane netlist, as the equivalence proof cuts it
PART_DIR = $(abspath $(BUILD_DIR)/parts)
part_netlist = $(PART_DIR)/$(1).v
pnr_part_work = $(abspath $(BUILD_DIR)/pnr-part-$(1))
pnr_part_results = $(call pnr_part_work,$(1))/results/asap7/$(1)/base

$(PART_DIR)/%.v: $(NETLIST_SYNTH)
	@mkdir -p $(PART_DIR)
	$(PYTHON) syn/netlist_part.py $(NETLIST_SYNTH) --block $* -o $@

# kept after a layout, because the routed proofs compare each layout with the part it read
.SECONDARY: $(foreach part,$(PNR_PARTS),$(call part_netlist,$(part)))

# the block ports that syn/pnr/config.mk lists for each part, against the connections of the top
PNR_BLOCK_PORTS_CHECK = $(PYTHON) syn/pnr/block_ports.py --config $(PNR_CONFIG) --top rtl/$(TOP).sv --parts "$(PNR_PARTS)"

PNR_REPORT = $(PYTHON) syn/pnr/pnr_report.py --tie-cells "$(ASAP7_TIE_CELLS)"
PNR_ROUTE_CHECK = $(PYTHON) syn/pnr/pnr_report.py --route-only
PNR_TABLE = $(PYTHON) syn/pnr/pnr_report.py --table $(foreach part,$(PNR_PARTS),$(part)=$(call pnr_part_work,$(part)))

# each part of a run is timed by time -v, whose records give the wall clock time and peak memory
TIME_V ?= /usr/bin/time -v

# $(1) work folder, $(2) flow call, $(3) run name. The flow stops after the detailed route, and
# the final steps run only when the router left no violation. The flow's route step itself fails
# when violations leave nets open. The check ends in one line naming the count (exit 1), and the
# tail of the log is shown only when it found no count or the step failed for another reason.
# The flow's copy of the netlist counts as out of date on every call, so the second call names it
# with -o, or it would lay out the part again from the start.
pnr_kept = $(foreach file,1_2_yosys.v 1_2_yosys.sdc,-o $(1)/results/asap7/$(2)/base/$(file))

define pnr_run
	$(TIME_V) -o $(1)/time_route.txt $(2) 5_2_route >> $(1)/flow.log 2>&1 || \
	  { $(PNR_ROUTE_CHECK) --time $(1)/time_route.txt $(1) asap7/$(3)/base; \
	    [ $$? -eq 1 ] || { tail -40 $(1)/flow.log; echo "pnr: the flow failed before or in the detailed route, see $(1)/flow.log"; }; \
	    exit 1; }
	@$(PNR_ROUTE_CHECK) --time $(1)/time_route.txt $(1) asap7/$(3)/base
	$(TIME_V) -o $(1)/time_finish.txt $(2) $(call pnr_kept,$(1),$(3)) finish >> $(1)/flow.log 2>&1 || \
	  { tail -40 $(1)/flow.log; cat $(1)/time_finish.txt; exit 1; }
	$(PNR_REPORT) --time $(1)/time_route.txt --time $(1)/time_finish.txt $(1) asap7/$(3)/base
endef

# one part, anew on each call
pnr-part-%: asap7-platform $(PART_DIR)/%.v
	@test -n "$(filter $*,$(PNR_PARTS))" || { echo "pnr-part-$*: $* is not in PNR_PARTS"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "pnr: $(LAYPNR) is not on PATH"; exit 1; }
	@$(PNR_BLOCK_PORTS_CHECK)
	rm -rf $(call pnr_part_work,$*) && mkdir -p $(call pnr_part_work,$*)
	@echo "pnr-part-$*: $(PNR_CORES) cores, log $(call pnr_part_work,$*)/flow.log"
	$(call pnr_run,$(call pnr_part_work,$*),$(call pnr_flow,$(call pnr_part_work,$*),$(call part_netlist,$*),$*,$*),$*)

# Every part is laid out, PNR_JOBS at a time in the order of PNR_PARTS, and the table of all parts
# follows. A part that misses does not stop the others, and the table then fails.
PNR_JOBS ?= 1
pnr: asap7-platform $(NETLIST_SYNTH)
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-part-,$(PNR_PARTS)) || true
	@$(PNR_TABLE)

# the table of the last layouts, without running them again
pnr-report:
	@$(PNR_TABLE)

# equivalence: the RTL as gatesyn's word-level reference against each netlist, with the macros as
# library cells compared at their pins and the synthesis stages as hints. golden_x is free, so the
# netlist must agree whatever an x of the reference holds; the reference's x findings are printed.
EQ_WORK = $(abspath $(BUILD_DIR)/equiv)
EQ_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)
comma = ,

# $(1) is the top, $(2) further lines of the job
define eqcheck_lines
input_paths:
  - ["ref/ref.v", "ref/ref.v.boxes"]
  - ["net/$(1).v", "ref/ref.v.boxes"]
verilog_design1_top: "$(1)"
verilog_design2_top: "$(1)"
liberty_files: [$(subst $() ,$(comma) ,$(foreach lib,$(EQ_LIBS),"$(lib)"))]
mode: replace
golden_x: free
coarse_cells: true
clock: ["clk"]
hints: ["net/stages"]
threads: $(EQCHECK_THREADS)
budget_wall_s: $(EQCHECK_BUDGET_S)
report_json: "report.json"
log_file: "eqcheck.log"$(2)
endef
define newline


endef
eqcheck_job = $(subst $(newline),\n,$(call eqcheck_lines,$(1),$(2)))\n

# $(1) reference folder, $(2) top, $(3) sources and options (words for gatesyn)
define write_reference
	rm -rf $(1) && mkdir -p $(1)
	$(GATESYN) ref --top $(2) $(addprefix --lib ,$(EQ_LIBS)) --ignore-assertions \
	  --findings $(1)/findings.txt -o $(1)/ref.v $(3) > $(1)/ref.log 2>&1 || { cat $(1)/ref.log; exit 1; }
	@! grep -E "^(x|z|undriven|full_case|parallel_case)\b" $(1)/findings.txt || \
	  echo "reference $(2): the netlist must match every value of the x above"
endef

# $(1) job folder, $(2) run name, $(3) what a pass proves. Only exit 0 passes: exit 2 ends a run
# with no answer, which proves nothing. The checker runs beside the search in a process of its own,
# so time -v gives only the largest process, and the report the peak of all.
define eqcheck_verdict
	cd $(1) && $(TIME_V) -o time.txt $(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	  grep -E "Verdict" run.log | tail -1; \
	  awk -F': ' '/Elapsed/ {wall = $$2} /Maximum resident/ {largest = $$2 / 1048576} \
	    match($$0, /"peak_rss_mb": *[0-9]+/) {total = substr($$0, RSTART + 14, RLENGTH - 14) / 1024} \
	    END {printf "equiv $(2): %s wall clock, peak %.1f GB over its processes, %.1f GB the largest\n", \
	      wall, total, largest}' time.txt $$(ls report.json 2>/dev/null); \
	  case $$status in \
	    0) echo "equiv $(2): proved, $(3)";; \
	    1) echo "equiv $(2): FAILED, the netlists differ, see $(1)/run.log";; \
	    2) echo "equiv $(2): FAILED, no answer (exit 2), so nothing is proved, see $(1)/run.log";; \
	    *) echo "equiv $(2): FAILED, refused or not run (exit $$status), see $(1)/run.log";; \
	  esac; \
	  exit $$status
endef

# $(1) run name, $(2) top, $(3) netlist, $(4) synthesis folder with its stages, $(5) reference
# folder, $(6) further lines of the job; eqcheck refuses inputs in its own folder, so they lie one
# folder below
define run_eqcheck
	rm -rf $(EQ_WORK)/$(1) && mkdir -p $(EQ_WORK)/$(1)/net
	cp -r $(5) $(EQ_WORK)/$(1)/ref
	cp $(3) $(EQ_WORK)/$(1)/net/$(2).v
	cp -r $(4)/stages $(EQ_WORK)/$(1)/net/stages
	printf '$(call eqcheck_job,$(2),$(6))' > $(EQ_WORK)/$(1)/job.yaml
	@$(call eqcheck_verdict,$(EQ_WORK)/$(1),$(1),equal to the RTL)
endef

# by parts: synth-4lane keeps each block of EQ_BLOCKS with the ports of its text, each block is
# proved alone against its RTL with the parameters of the 4-lane build, and the top's own logic is
# proved with the blocks as black boxes at their pins
EQ_SYNTH_DIR = $(abspath $(BUILD_DIR)/synth-4lane)
eq_block_lanes = $(if $(filter $(1),$(EQ_BLOCKS_LANES)),$(PARAMS_4lane))
eq_block_params = $(addprefix -G ,$(call eq_block_lanes,$(1)))

# The stages of synth-4lane are too large for a ladder, so each block of EQ_HINT_BLOCKS is
# synthesized alone from its reference's file list and parameters, and that run's stages guide the
# proof of the cut. Hints are not believed, so the candidate and the claim stay the same.
EQ_HINT_BLOCKS ?= pho_xlink
eq_hint_dir = $(EQ_WORK)/hints-$(1)
eq_block_stages = $(if $(filter $(1),$(EQ_HINT_BLOCKS)),$(call eq_hint_dir,$(1)),$(EQ_SYNTH_DIR))

# $(1) block
define eq_hint_synthesis
	@echo "equiv block-$(1): hints from a synthesis of $(1) alone in $(call eq_hint_dir,$(1))"
	$(call run_synthesis,$(1),$(call eq_hint_dir,$(1)),$(call read_filelist,$(FILELIST_4lane)),$(call eq_block_lanes,$(1)),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(TRIG_SDC))
endef

equiv-block-%: asap7-platform $(PART_DIR)/%.v
	@test -n "$(filter $*,$(EQ_BLOCKS))" || { echo "equiv-block-$*: $* is not in EQ_BLOCKS"; exit 1; }
	$(call write_reference,$(EQ_WORK)/ref-$*,$*,$(call eq_block_params,$*) -f $(FILELIST_4lane))
	$(if $(filter $*,$(EQ_HINT_BLOCKS)),$(call eq_hint_synthesis,$*))
	$(call run_eqcheck,block-$*,$*,$(call part_netlist,$*),$(call eq_block_stages,$*),$(EQ_WORK)/ref-$*)

# The blocks' outputs are free inputs of the top's proof, so logic of the top that mixes them before
# a macro pin may pulse in the netlist where the reference's word-level cell cannot. The design has
# one clock and the macros sample their pins at its edge, where timing covers them, so the pulse rule
# is dropped for this part alone.
define EQ_TOP_LINES

control_rule: off
endef

equiv-top: asap7-platform $(NETLIST_SYNTH)
	$(call write_reference,$(EQ_WORK)/ref-top,$(TOP),$(addprefix -G ,$(PARAMS_4lane)) \
	  $(addprefix --blackbox ,$(EQ_BLOCKS)) --boxes-by-parameters -f $(FILELIST_4lane))
	mkdir -p $(EQ_WORK)/parts
	$(PYTHON) syn/netlist_part.py $(NETLIST_SYNTH) --top $(TOP) --blocks "$(EQ_BLOCKS)" \
	  --boxes $(EQ_WORK)/ref-top/ref.v.boxes -o $(EQ_WORK)/parts/$(TOP).v
	$(call run_eqcheck,top,$(TOP),$(EQ_WORK)/parts/$(TOP).v,$(EQ_SYNTH_DIR),$(EQ_WORK)/ref-top,$(EQ_TOP_LINES))

# every part is run, and the target fails if any part is not proved
equiv:
	@status=0; for part in top $(addprefix block-,$(EQ_BLOCKS)); do \
	  $(MAKE) --no-print-directory equiv-$$part || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "equiv: not every part is proved"; exit 1; fi
	@echo "equiv: the top and all $(words $(EQ_BLOCKS)) blocks of the 4-lane netlist are proved equal to the RTL"

# the whole synthesized netlist in one proof, which ran out of its budget before
equiv-reference: asap7-platform
	$(call write_reference,$(EQ_WORK)/ref,$(TOP),$(addprefix -G ,$(PARAMS_4lane)) -f $(FILELIST_4lane))

equiv-synth: equiv-reference $(NETLIST_SYNTH)
	$(call run_eqcheck,synth,$(TOP),$(NETLIST_SYNTH),$(dir $(NETLIST_SYNTH)),$(EQ_WORK)/ref)

# Each routed part is proved against the part that the layout read, register by register from the
# first clock (mode strict), and that part against the RTL by equiv-block-<module>. The layout keeps
# every register and only resizes, buffers and rebuilds the logic between them. Against the
# word-level reference the control rule found no partner of the reset synchronizer's flops, which
# the synthesized netlist has, so the rule stays on here and checks the clock and reset trees.
define layout_lines
input_paths: ["net/synth.v", "net/routed.v"]
verilog_design1_top: "$(1)"
verilog_design2_top: "$(1)"
liberty_files: [$(subst $() ,$(comma) ,$(foreach lib,$(EQ_LIBS),"$(lib)"))]
mode: strict
registers: paired
clock: ["clk"]
threads: $(EQCHECK_THREADS)
budget_wall_s: $(EQCHECK_BUDGET_S)
report_json: "report.json"
log_file: "eqcheck.log"
endef
layout_job = $(subst $(newline),\n,$(call layout_lines,$(1)))\n

# $(1) run name, $(2) top, $(3) results folder of the layout, $(4) netlist that the proof against
# the RTL covers, which must be the one that the layout read
define run_layout_proof
	@test -f $(3)/6_final.v || { echo "equiv $(1): FAILED, no routed netlist in $(3)"; exit 1; }
	@cmp -s $(3)/1_2_yosys.v $(4) || \
	  { echo "equiv $(1): FAILED, the layout in $(3) was not made from $(4)"; exit 1; }
	rm -rf $(EQ_WORK)/$(1) && mkdir -p $(EQ_WORK)/$(1)/net
	cp $(3)/1_2_yosys.v $(EQ_WORK)/$(1)/net/synth.v
	cp $(3)/6_final.v $(EQ_WORK)/$(1)/net/routed.v
	printf '$(call layout_job,$(2))' > $(EQ_WORK)/$(1)/job.yaml
	@$(call eqcheck_verdict,$(EQ_WORK)/$(1),$(1),equal to the synthesized netlist)
	@$(PYTHON) -c 'import json, sys; r = json.load(open(sys.argv[1]))["registers"]; \
	  print("equiv $(1): %d registers paired, %d of the synthesized netlist and %d of the routed one unpaired" \
	  % (r["paired"], r["unpaired"][0], r["unpaired"][1]))' $(EQ_WORK)/$(1)/report.json
endef

equiv-layout-part-%: asap7-platform $(PART_DIR)/%.v
	$(call run_layout_proof,layout-part-$*,$*,$(call pnr_part_results,$*),$(call part_netlist,$*))

# every part runs both proofs, and the target fails unless all are proved
equiv-routed:
	@status=0; for part in $(PNR_PARTS); do \
	  $(MAKE) --no-print-directory equiv-layout-part-$$part || status=1; \
	  $(MAKE) --no-print-directory equiv-block-$$part || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "equiv-routed: FAILED, not every routed part is proved equal to its RTL"; exit 1; fi
	@echo "equiv-routed: all $(words $(PNR_PARTS)) routed parts are proved equal to their synthesized parts, and those to the RTL"

# one unit alone, against the netlist of synth-<unit>
unit_netlist = $(abspath $(BUILD_DIR)/synth-$(1)/$(UNIT_TOP_$(1)).v)

equiv-unit-%: asap7-platform
	@test -f $(call unit_netlist,$*) || { echo "equiv-unit-$*: run make synth-$* first"; exit 1; }
	$(call write_reference,$(EQ_WORK)/ref-$*,$(UNIT_TOP_$*),$(UNIT_SOURCES_$*))
	$(call run_eqcheck,unit-$*,$(UNIT_TOP_$*),$(call unit_netlist,$*),$(abspath $(BUILD_DIR)/synth-$*),$(EQ_WORK)/ref-$*)

# gate-level simulation of the synthesized 4-lane netlist from unknown values, with the platform's
# cell models and no timing, under the 4-lane top testbench
POPPY_GLS_TESTS ?= smoke capture_bresp
GLS_CELLS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v

# $(1) work folder, $(2) netlist
define run_gls
	@mkdir -p $(1)
	@echo "gls: $(2)"
	sed -E 's/^module $(TOP) ?\(/module pho_trig_netlist(/' $(2) > $(1)/pho_trig_netlist.v
	@grep -q '^module pho_trig_netlist(' $(1)/pho_trig_netlist.v || { echo "gls: no module $(TOP) in $(2)"; exit 1; }
	@status=0; for test in $(POPPY_GLS_TESTS); do \
	  $(POPPY) sim --top tb_top_lanes4 --seed 1 --timescale 1ns/1ps -nospecify --cache $(1)/cache \
	    +incdir+dv/model +incdir+dv/top rtl/pho_pkg.sv rtl/pho_regs_pkg.sv $(GLS_CELLS) \
	    $(call read_filelist,$(MACRO_MODELS)) $(1)/pho_trig_netlist.v dv/gls/pho_trig_gls_top.sv dv/top/tb_top.sv \
	    +seed=1 +test=$$test > $(1)/$$test.log 2>&1; \
	  result=$$?; \
	  if [ $$result -eq 0 ] && grep -q "^TEST PASSED" $(1)/$$test.log; then echo "gls $$test: passed"; \
	  else echo "gls $$test: FAILED (exit $$result), see $(1)/$$test.log"; status=1; fi; \
	done; exit $$status
endef

gls-synth: asap7-platform $(NETLIST_SYNTH)
	@echo "gls-synth: the synthesized netlist, not the routed one"
	$(call run_gls,$(abspath $(BUILD_DIR)/gls-synth),$(NETLIST_SYNTH))

FLOW_TOOLS += $(LAYPNR) $(EQCHECK)

.PHONY: pnr pnr-report equiv equiv-top equiv-reference equiv-synth equiv-routed gls-synth
