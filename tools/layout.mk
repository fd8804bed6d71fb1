# =============================================================================
# layout.mk : place and route by laypnr, included by the Makefile
# =============================================================================

# The stock OpenROAD flow scripts run with laypnr in place of openroad, from
# layout/config.mk and layout/vtnr.sdc, with the units of vtnr_top kept as
# modules whose ports are unchanged, so that the routed netlist can be proved
# unit by unit. The netlist is synthesized again by the recipe of make equiv
# on every call, so that no netlist older than the RTL is laid out. The steps
# after the flow run even when one of them fails, so that one call reports
# every miss.
PNR_DIR        = $(BUILD)/pnr
PNR_LOG        = $(PNR_DIR)/flow.log
PNR_NETLIST    = $(EQ_SYN_OUT)/vtnr_top.v
PNR_RESULTS    = $(abspath $(PNR_DIR))/results/asap7/vtnr_top/base
PNR_ROUTED     = $(PNR_RESULTS)/6_final.v
PNR_GATE_TESTS ?= top_smoke

# Detailed routing, the largest stage, peaked at 13.1 GB on 4 cores and at
# 13.2 GB on 5, so a core adds little memory. 6 cores leave two of the 8 to
# other jobs.
PNR_CORES      ?= 6

# PNR_RESUME=1 continues a run that stopped, from its last finished stage. The
# flow remakes every stage from the netlist copy unless that copy is held old,
# and the new synthesis must then match it.
PNR_RESUME       ?= 0
PNR_KEEP_NETLIST = $(if $(filter 1,$(PNR_RESUME)),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

PNR_FLOW_VARS = OPENROAD_HIERARCHICAL=1 \
                PRE_SYNTH_TCL=$(CURDIR)/tools/pnr_keep_units.tcl \
                POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_release_units.tcl \
                DESIGN_CONFIG=$(CURDIR)/layout/config.mk \
                LAYOUT_DIR=$(CURDIR)/layout \
                NETLIST=$(abspath $(PNR_NETLIST)) \
                WORK_HOME=$(abspath $(PNR_DIR)) \
                OPENROAD_EXE=$(shell command -v laypnr) \
                NUM_CORES=$(PNR_CORES)

# The sub-makes, the flow's among them, are named through this variable, so
# that make -n pnr prints them instead of starting them.
PNR_MAKE = $(MAKE) --no-print-directory

define PNR_CMD
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v laypnr > /dev/null || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@for tool in gatesyn eqcheck poppy; do \
	  command -v $$tool > /dev/null || { echo "pnr: $$tool is not on PATH"; exit 1; }; \
	done
	@test "$(EQ_SIZE)" = reduced || { echo "pnr: the layout is of the reduced build, not of EQ_SIZE=$(EQ_SIZE)"; exit 1; }
	@test -n "$(EQ_UNITS)" || { echo "pnr: no unit was found in $(SOURCE_ROOT)/rtl/vtnr_top.sv"; exit 1; }
	$(EQ_SYNTH_CMD)
	@if [ "$(PNR_RESUME)" = 1 ]; then \
	  cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v || \
	    { echo "pnr: the netlist differs from the one of the run to continue, or that run has none"; exit 1; }; \
	else \
	  rm -rf $(addprefix $(PNR_DIR)/,logs reports results objects) $(PNR_LOG); \
	fi
	@mkdir -p $(PNR_DIR)
	@echo "pnr: laypnr on $(PNR_CORES) cores, netlist $(PNR_NETLIST), log in $(PNR_LOG)"
	@start=$$(date +%s); \
	  $(PNR_MAKE) -C $(PNR_DIR) -f $$FLOW_HOME/Makefile $(PNR_FLOW_VARS) $(PNR_KEEP_NETLIST) finish >> $(PNR_LOG) 2>&1; \
	  status=$$?; \
	  echo "pnr: wall time $$(( $$(date +%s) - start )) s" | tee -a $(PNR_LOG); \
	  if [ $$status -ne 0 ]; then tail -30 $(PNR_LOG); echo "pnr: FAILED, the flow exited $$status"; exit 1; fi
	@failed=; \
	  $(PYTHON) layout/pnr_summary.py $(PNR_DIR) --rtl-top $(SOURCE_ROOT)/rtl/$(TOP).sv --sdc layout/vtnr.sdc \
	    > $(PNR_DIR)/summary.txt 2>&1 || failed="$$failed layout"; \
	  cat $(PNR_DIR)/summary.txt; \
	  $(PNR_MAKE) equiv EQ_NETLIST=$(PNR_ROUTED) || failed="$$failed equivalence"; \
	  $(PNR_MAKE) gate GATE_NETLIST=$(PNR_NETLIST) GATE_TESTS="$(PNR_GATE_TESTS)" || failed="$$failed gate-level"; \
	  if [ -n "$$failed" ]; then echo "pnr: FAILED in:$$failed"; exit 1; fi
	@echo "pnr: passed (layout, equivalence of the routed netlist, gate-level test)"
endef
