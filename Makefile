# Phonolite-TRIG: the tools behind these targets are set in tools/flow.mk (see tools/README.rst)

SHELL := /bin/bash
PYTHON ?= python3
BUILD_DIR ?= build

TOP := pho_trig_top
BUILDS := default trig_only 4lane

FILELIST_default := rtl/pho_trig.f
FILELIST_trig_only := rtl/pho_trig.f
FILELIST_4lane := rtl/pho_trig.f

PARAMS_default :=
PARAMS_trig_only := DICT_EN=0 CAPTURE_EN=0
PARAMS_4lane := NUM_LANES=4

MACRO_MODELS := rtl/macros/pho_macros.f
CHECKERS := dv/checkers.f
TRIG_SDC := syn/pho_trig.sdc

TEST_ARGS ?=
MUTANT_ARGS ?=

read_filelist = $(shell sed -e 's@//.*@@' -e 's@\#.*@@' $(1))

include syn/asap7.mk
include syn/pho_seq.mk
include syn/units.mk
include tools/flow.mk
include tools/signoff.mk
include dv/coverage.mk
include dv/formal/formal.mk
include dv/top/regress.mk

.PHONY: all lint lint-wrappers format-check format elab test dict-placement drain-rate synth-seq synth synth-trig-only synth-4lane mutants \
  mutants-ci clean \
  $(addprefix synth-,$(UNITS_ALONE))

all: lint elab test

# every RTL file and checker in the layout that .verible_format gives
FORMAT_FILES := $(wildcard rtl/*.sv rtl/checkers/*.sv rtl/macros/*.sv)
VERIBLE_FORMAT ?= verible-verilog-format

lint: format-check lint-wrappers $(addprefix lint-,$(BUILDS))

# the gate-level wrapper is generated from the top's header, and the formal DMA wrapper copies the
# capture top's instance
lint-wrappers:
	$(PYTHON) dv/gls/wrappers.py check

format-check:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "format: $(VERIBLE_FORMAT) is not on PATH"; exit 1; }
	@status=0; for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible_format --verify $$file > /dev/null 2>&1 || \
	    { echo "format: $$file differs from its formatted layout (make format)"; status=1; }; \
	done; exit $$status
	@echo "format: $(words $(FORMAT_FILES)) files clean"

format:
	$(VERIBLE_FORMAT) --flagfile=.verible_format --inplace $(FORMAT_FILES)

elab: $(addprefix elab-,$(BUILDS))

test:
	$(PYTHON) dv/run_tests.py --out $(BUILD_DIR)/tests $(TEST_ARGS)

# sequencer alone at the slow corner, before integration
synth-seq: synth-seq-run

# whole design, outside CI
synth: synth-run

# trigger-only and 4-lane builds at the slow corner
synth-trig-only: synth-trig-only-run

synth-4lane: synth-4lane-run

# one unit alone, before integration
$(addprefix synth-,$(UNITS_ALONE)): synth-%: synth-unit-%

# dictionary placement at 40% occupancy and the capture drain rate, each a test of the suite, the
# drain rate for the full buffer and for 32 segments of 64 entries
dict-placement:
	$(PYTHON) dv/run_tests.py --out $(BUILD_DIR)/dict-placement --only top_dict_placement --show '^(placement|miss):'

drain-rate:
	$(PYTHON) dv/run_tests.py --out $(BUILD_DIR)/drain-rate --only top_capture_rate --only capture_segment_rate \
	  --show '^drain rate:'

mutants:
	$(PYTHON) dv/mutate.py run $(MUTANT_ARGS)

mutants-ci:
	$(PYTHON) dv/mutate.py run --active $(MUTANT_ARGS)

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,elab tests synth-seq synth synth-trig-only synth-4lane mutants) \
	  $(addprefix $(BUILD_DIR)/synth-,$(UNITS_ALONE))
