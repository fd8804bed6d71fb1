# =============================================================================
# layout.mk : place and route by laypnr, included by the Makefile
# =============================================================================

# The stock OpenROAD flow scripts run with laypnr in place of openroad, from
# layout/config.mk and layout/vtnr.sdc, on the netlist of make equiv, whose
# units are kept as modules with their ports unchanged, so that the routed
# netlist can be proved unit by unit. PNR_UNITS=0 lays out the flat netlist
# of synth-reduced instead, which no proof covers.
PNR_UNITS   ?= 1
PNR_DIR     = $(BUILD)/pnr
PNR_CORES   ?= 4
PNR_LOG     = $(PNR_DIR)/flow.log

# PNR_RESUME=1 continues a run that stopped, from its last finished stage. The
# flow remakes every stage from the netlist copy unless that copy is held old.
PNR_RESUME       ?= 0
PNR_RESULTS      = $(abspath $(PNR_DIR))/results/asap7/vtnr_top/base
PNR_KEEP_NETLIST = $(if $(filter 1,$(PNR_RESUME)),-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

ifeq ($(PNR_UNITS),1)
PNR_NETLIST    ?= $(SYN_DIR)/reduced_units/vtnr_top.v
PNR_SOURCE      = make equiv
PNR_UNITS_VARS  = OPENROAD_HIERARCHICAL=1 PRE_SYNTH_TCL=$(CURDIR)/tools/pnr_keep_units.tcl \
                  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_release_units.tcl
else
PNR_NETLIST    ?= $(SYN_DIR)/reduced/vtnr_top.v
PNR_SOURCE      = make synth-reduced
endif

PNR_FLOW_VARS = $(PNR_UNITS_VARS) \
                DESIGN_CONFIG=$(CURDIR)/layout/config.mk \
                LAYOUT_DIR=$(CURDIR)/layout \
                NETLIST=$(abspath $(PNR_NETLIST)) \
                WORK_HOME=$(abspath $(PNR_DIR)) \
                OPENROAD_EXE=$(shell command -v laypnr) \
                NUM_CORES=$(PNR_CORES)

define PNR_CMD
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@command -v laypnr > /dev/null || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@test -s $(PNR_NETLIST) || { echo "pnr: $(PNR_NETLIST) is missing, run $(PNR_SOURCE)"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@if [ "$(PNR_RESUME)" != 1 ]; then rm -f $(PNR_LOG); fi
	@echo "pnr: laypnr on $(PNR_CORES) cores, netlist $(PNR_NETLIST), log in $(PNR_LOG)"
	@start=$$(date +%s); \
	  $(MAKE) -C $(PNR_DIR) -f $$FLOW_HOME/Makefile $(PNR_FLOW_VARS) $(PNR_KEEP_NETLIST) finish >> $(PNR_LOG) 2>&1; \
	  status=$$?; \
	  echo "pnr: wall time $$(( $$(date +%s) - start )) s" | tee -a $(PNR_LOG); \
	  if [ $$status -ne 0 ]; then tail -30 $(PNR_LOG); echo "pnr: the flow exited $$status"; exit 1; fi
	$(PYTHON) layout/pnr_summary.py $(PNR_DIR) > $(PNR_DIR)/summary.txt; \
	  status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status
endef
