# =============================================================================
# synth.mk : synthesis commands, included by the Makefile
# =============================================================================

SYN_DIR = $(BUILD)/syn
SYN_THREADS ?= 2
SYN_SIZE    ?= full

# Root of the rtl/ folder that is synthesized; the work tree unless a copy of
# the RTL is given
SOURCE_ROOT ?= .

SYN_DEFINES_full    :=
SYN_DEFINES_reduced = $(DEFINES_reduced)

SYN_OUT = $(SYN_DIR)/$(SYN_SIZE)
SYN_LOG = $(SYN_OUT)/synth.log

# A run passes only when gatesyn exits 0, every report is written, no
# constraint line was skipped (SDC-002) and the slack report can be read.
SYN_REPORTS = summary.rpt endpoints.rpt paths.rpt paths_registers.rpt paths_outputs.rpt \
              paths_macros.rpt paths_macro_reads.rpt worst.rpt estimate.rpt area.rpt memories.rpt drv.rpt

define SYN_CMD
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_OUT)
	@rm -rf $(addprefix $(SYN_OUT)/,$(SYN_REPORTS) vtnr_top.v stages)
	@echo "synth: gatesyn, $(SYN_SIZE) size, RTL in $(SOURCE_ROOT)/rtl, log in $(SYN_LOG)"
	@start=$$(date +%s); \
	  gatesyn tools/synth.tcl $(SYN_OUT) $(SYN_THREADS) $(SOURCE_ROOT) $(SYN_DEFINES_$(SYN_SIZE)) > $(SYN_LOG) 2>&1; \
	  status=$$?; \
	  echo "synth: wall time $$(( $$(date +%s) - start )) s" | tee -a $(SYN_LOG); \
	  if [ $$status -ne 0 ]; then tail -30 $(SYN_LOG); echo "synth: gatesyn exited $$status"; exit 1; fi
	@for report in $(SYN_REPORTS) vtnr_top.v; do \
	  test -s $(SYN_OUT)/$$report || { echo "synth: $(SYN_OUT)/$$report is missing or empty"; exit 1; }; \
	done
	@if grep -q "SDC-002" $(SYN_LOG); then \
	  grep "SDC-002" $(SYN_LOG); echo "synth: a constraint line was not applied"; exit 1; fi
	$(PYTHON) tools/syn_summary.py $(SYN_OUT) > $(SYN_OUT)/timing_summary.txt; \
	  status=$$?; cat $(SYN_OUT)/timing_summary.txt; exit $$status
endef
