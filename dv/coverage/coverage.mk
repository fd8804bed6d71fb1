# =============================================================================
# coverage.mk : line, branch and covergroup coverage of the listed tests
# =============================================================================

COVERAGE_DIR      := dv/coverage
COVERAGE_JOBS     ?= $(JOBS)
COVERAGE_PLUSARGS ?=
# The throughput runs repeat configurations of shorter tests at large frames
# and run without coverage in make test.
COVERAGE_FILTER   ?= ^(?!(top|cmp)_tput_)

.PHONY: coverage

# The benches and data files are those of make test, so a run that make test
# made with the same command and binary is not repeated.
coverage:
	$(PYTHON) $(COVERAGE_DIR)/run_coverage.py --jobs $(COVERAGE_JOBS) --build-dir $(BUILD)/coverage \
	  --bench-dir $(BUILD)/sim --filter '$(COVERAGE_FILTER)' $(addprefix --plusarg ,$(COVERAGE_PLUSARGS))
