# =============================================================================
# coverage.mk : line and branch coverage of the listed tests
# =============================================================================

COVERAGE_DIR  := dv/coverage
COVERAGE_JOBS ?= $(JOBS)

.PHONY: coverage coverage-report

# builds, runs every listed test, merges and reports into build/coverage
coverage:
	$(PYTHON) $(COVERAGE_DIR)/run_coverage.py --jobs $(COVERAGE_JOBS) --build-dir $(BUILD)/coverage

# both reports again from the data and logs of the last run
coverage-report:
	$(PYTHON) $(COVERAGE_DIR)/scenarios.py $(BUILD)/coverage/logs \
	  --output $(BUILD)/coverage/scenarios.txt
	$(PYTHON) $(COVERAGE_DIR)/report.py $(BUILD)/coverage/merged.dat \
	  --source $(BUILD)/coverage/source --output $(BUILD)/coverage/report.txt
