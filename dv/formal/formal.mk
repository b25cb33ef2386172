# proofs with SymbiYosys, each with the planted faults that it must catch

FORMAL_ARGS ?=

formal:
	$(PYTHON) dv/formal/run_formal.py --out $(BUILD_DIR)/formal $(FORMAL_ARGS)

.PHONY: formal
