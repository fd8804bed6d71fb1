# =============================================================================
# coverage.mk : line, branch and covergroup coverage of the listed tests
# =============================================================================

COVERAGE_DIR      := dv/coverage
COVERAGE_JOBS     ?= $(JOBS)
COVERAGE_PLUSARGS ?=

.PHONY: coverage

coverage:
	$(PYTHON) $(COVERAGE_DIR)/run_coverage.py --jobs $(COVERAGE_JOBS) --build-dir $(BUILD)/coverage \
	  $(addprefix --plusarg ,$(COVERAGE_PLUSARGS))
