# long random regression of the top, outside CI

REGRESS_SEEDS ?= 200
REGRESS_FIRST ?= 1000
REGRESS_CYCLES ?= 6000
REGRESS_JOBS ?= 2
# a shared lock file, if set, is held while the optimized model builds
REGRESS_LOCK ?=
REGRESS_ARGS ?=

.PHONY: regress

regress:
	$(PYTHON) dv/top/regress.py --seeds $(REGRESS_SEEDS) --first $(REGRESS_FIRST) \
	  --cycles $(REGRESS_CYCLES) --jobs $(REGRESS_JOBS) --out $(BUILD_DIR)/regress \
	  $(if $(REGRESS_LOCK),--lock $(REGRESS_LOCK)) $(REGRESS_ARGS)
