# =============================================================================
# Makefile : lint, elaboration and tests
# =============================================================================

TOP     := vtnr_top
RTL_F   := rtl/vtnr.f
BUILD   := build
PYTHON  ?= python3
JOBS    ?= $(shell nproc)
SEED    ?= 1

include tools/flow.mk
include tools/synth.mk
include tools/layout.mk
include tools/equiv.mk
include tools/gate.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-sim test-four-state test-model test-sw clean \
        penalty-sweep fine-texture \
        synth synth-reduced pnr equiv gate

all: lint elab test

# =============================================================================
# Lint of every shipped build: full size and the reduced layout size
# =============================================================================

DEFINES_reduced := VTNR_MAX_WIDTH=512 VTNR_MAX_HEIGHT=512

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@echo "lint: verilator, full build"
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_F) --top-module $(TOP)
	@echo "lint: verilator, reduced build"
	verilator --lint-only -Wall $(addprefix +define+,$(DEFINES_reduced)) \
	  rtl/lint/verilator.vlt -f $(RTL_F) --top-module $(TOP)

lint-slang:
	@echo "lint: slang, full build"
	slang --quiet -f $(RTL_F) --top $(TOP)
	@echo "lint: slang, reduced build"
	slang --quiet $(addprefix -D,$(DEFINES_reduced)) -f $(RTL_F) --top $(TOP)

# Every RTL file must be left unchanged by the formatter's defaults.
lint-format:
	@echo "lint: format of rtl/*.sv"
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format is not on PATH"; exit 1; }
	@status=0; for file in rtl/*.sv; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "lint: $$file is not formatted"; status=1; }; \
	done; exit $$status

# =============================================================================
# Elaboration by synthesis
# =============================================================================

# Reads that can pass the end of an array are refused as well. An empty
# pattern matches every line, and a missing log is an error, so neither passes.
elab:
	@mkdir -p $(BUILD)
	$(ELAB_CMD) > $(BUILD)/elab.log 2>&1 || { tail -40 $(BUILD)/elab.log; exit 1; }
	@grep -E -e '$(ELAB_REFUSED)' $(BUILD)/elab.log; status=$$?; \
	  if [ $$status -ne 1 ]; then \
	    echo "elab: refused, reads past the end of an array (or no log)"; exit 1; \
	  fi
	@tail -3 $(BUILD)/elab.log

# =============================================================================
# Synthesis, layout, equivalence and gate-level runs, outside CI. SYN_SIZE is
# full (default) or reduced, and SOURCE_ROOT names a copy of rtl/ and dv/.
# =============================================================================

synth:
	$(SYN_CMD)

synth-reduced:
	$(MAKE) synth SYN_SIZE=reduced

pnr:
	$(PNR_CMD)

equiv:
	$(EQ_CMD)

gate:
	$(GATE_CMD)

# =============================================================================
# Tests
# =============================================================================

# The benches are built for coverage and every run leaves its data file, which
# make coverage takes instead of running the test again. The four-state runs
# share the jobs of test-sim. Every bench compiles the same runtime library,
# which the compiler cache (where installed) compiles once.
TEST_CACHE ?= $(shell command -v ccache)

# The throughput runs repeat the configurations of shorter tests at large
# frames, so they run on a bench built without coverage and are left out of it.
TEST_PLAIN ?= ^(top|cmp)_tput_

test: test-model test-sw test-sim

test-sim:
	OBJCACHE=$(TEST_CACHE) CCACHE_DIR=$(abspath $(BUILD))/ccache \
	  $(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --build-dir $(BUILD)/sim --coverage \
	  --plain '$(TEST_PLAIN)' --four-state "$(SIM4_CMD)" --random-start "$(SIM4_RANDOM_START)"

test-four-state:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --build-dir $(BUILD)/sim4 --lists '' \
	  --four-state "$(SIM4_CMD)" --random-start "$(SIM4_RANDOM_START)"

test-model:
	$(PYTHON) dv/scripts/check_model.py
	$(PYTHON) dv/scripts/check_mean_table.py

# Model accuracy over PENALTY at 8-bit depth, with 4 and 8 support columns at
# 8x8, on the two accuracy phantoms and the texture of model_accuracy
SWEEP_PENALTIES := 0 2 4 8 16 32 64
SWEEP_COLUMNS   := 4 8
SWEEP_DIR        = $(BUILD)/penalty_sweep
SWEEP_VERILATOR  = verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 2

penalty-sweep:
	@mkdir -p $(SWEEP_DIR)
	$(SWEEP_VERILATOR) --top-module tb_model_phantoms -f dv/model/tb_model_phantoms.f \
	  -Mdir $(SWEEP_DIR)/phantoms > $(SWEEP_DIR)/build.log 2>&1 || { tail -20 $(SWEEP_DIR)/build.log; exit 1; }
	$(SWEEP_VERILATOR) --top-module tb_model_accuracy -f dv/model/tb_model_accuracy.f \
	  -Mdir $(SWEEP_DIR)/accuracy >> $(SWEEP_DIR)/build.log 2>&1 || { tail -20 $(SWEEP_DIR)/build.log; exit 1; }
	@rm -f $(SWEEP_DIR)/results.txt
	@for columns in $(SWEEP_COLUMNS); do for penalty in $(SWEEP_PENALTIES); do \
	  log=$(SWEEP_DIR)/c$${columns}_p$${penalty}; \
	  $(SWEEP_DIR)/phantoms/Vtb_model_phantoms +penalty=$$penalty +columns=$$columns > $$log.phantoms.log 2>&1 && \
	  $(SWEEP_DIR)/accuracy/Vtb_model_accuracy +seed=1 +penalty=$$penalty +columns=$$columns > $$log.texture.log 2>&1 && \
	  grep -q "TEST PASSED" $$log.phantoms.log && grep -q "TEST PASSED" $$log.texture.log || \
	  { echo "penalty-sweep: run failed, see $$log.*.log"; exit 1; }; \
	  grep -h "^RESULT" $$log.phantoms.log | sed "s/^RESULT //" >> $(SWEEP_DIR)/results.txt; \
	  grep -h "^RESULT" $$log.texture.log | sed "s/^RESULT motion_\(.*\) \([0-9.]*%\) \(.*\)/\1 penalty $$penalty columns $$columns: \2 \3/" \
	    >> $(SWEEP_DIR)/results.txt; \
	done; done
	@cat $(SWEEP_DIR)/results.txt

# Model accuracy at PENALTY 8 on draws 0 to 9 of the fine texture, draw 2
# being fine_texture.hex of dv/tests/cases
FINE_DRAWS = 10
FINE_DIR   = $(BUILD)/fine_texture

fine-texture:
	@mkdir -p $(FINE_DIR)
	$(SWEEP_VERILATOR) --top-module tb_model_phantoms -f dv/model/tb_model_phantoms.f \
	  -Mdir $(FINE_DIR)/bench > $(FINE_DIR)/build.log 2>&1 || { tail -20 $(FINE_DIR)/build.log; exit 1; }
	$(PYTHON) dv/scripts/make_phantoms.py --fine-draws $(FINE_DRAWS) --out $(FINE_DIR)
	@rm -f $(FINE_DIR)/results.txt
	@draw=0; while [ $$draw -lt $(FINE_DRAWS) ]; do \
	  log=$(FINE_DIR)/d$$draw.log; \
	  $(FINE_DIR)/bench/Vtb_model_phantoms +phantom=$(FINE_DIR)/fine_texture_d$$draw.hex \
	    +name=fine_d$$draw > $$log 2>&1 && grep -q "TEST PASSED" $$log || \
	    { echo "fine-texture: run failed, see $$log"; exit 1; }; \
	  grep -h "^RESULT" $$log | sed "s/^RESULT //" >> $(FINE_DIR)/results.txt; \
	  draw=$$((draw + 1)); \
	done
	@cat $(FINE_DIR)/results.txt

# The register header against the specified register map
test-sw:
	@mkdir -p $(BUILD)
	$(CC) -std=c11 -Wall -Wextra -Werror -I sw dv/sw/regs_check.c -o $(BUILD)/regs_check
	$(BUILD)/regs_check

clean:
	rm -rf $(BUILD)
