# =============================================================================
# coverage.mk : line, branch and covergroup coverage of the listed tests
# =============================================================================

COVERAGE_DIR      := dv/coverage
COVERAGE_JOBS     ?= $(JOBS)
COVERAGE_PLUSARGS ?=
# The throughput runs repeat configurations of shorter tests at large frames.
COVERAGE_FILTER   ?= ^(?!top_tput_)

.PHONY: coverage

coverage:
	$(PYTHON) $(COVERAGE_DIR)/run_coverage.py --jobs $(COVERAGE_JOBS) --build-dir $(BUILD)/coverage \
	  --filter '$(COVERAGE_FILTER)' $(addprefix --plusarg ,$(COVERAGE_PLUSARGS))
