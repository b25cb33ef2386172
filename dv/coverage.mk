# line, branch and covergroup coverage of every test under the coverage build
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_ARGS ?=

# a shared lock file, if set, is held while the top-level testbenches build
COVERAGE_LOCK ?=

.PHONY: coverage coverage-report

coverage:
	$(PYTHON) dv/coverage.py --out $(BUILD_DIR)/coverage --jobs $(COVERAGE_JOBS) \
	  $(if $(COVERAGE_LOCK),--lock $(COVERAGE_LOCK)) $(COVERAGE_ARGS)

# figures of the last run, without running the tests again
coverage-report:
	$(PYTHON) dv/coverage.py --out $(BUILD_DIR)/coverage --report-only $(COVERAGE_ARGS)
