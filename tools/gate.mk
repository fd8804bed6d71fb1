# =============================================================================
# gate.mk : gate-level tests by poppy, included by the Makefile
# =============================================================================

# The netlist of make equiv, the one laid out, runs in the top-level
# testbench in four states, from unknown register and RAM contents. The file
# list is dv/tb/tb.f with rtl/vtnr.f swapped for the packages, the RAM
# models, the macro views on them, the netlist and the ASAP7 cell models. The
# testbench and the RTL packages and models are read from SOURCE_ROOT, where
# the runs start. VTNR_GATE_LEVEL is defined so that the testbench can leave
# out monitors that read nets inside the RTL units, which the netlist does not
# have.
GATE_DIR     = $(BUILD)/gate
GATE_NETLIST ?= $(SYN_DIR)/reduced_units/vtnr_top.v
GATE_TESTS   ?= top_motion_accuracy_b16 top_random_s11 top_motion_read_error_b16
GATE_LIST    = $(abspath $(GATE_DIR))/gate.f
GATE_ROOT    = $(abspath $(SOURCE_ROOT))
GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SIM     = poppy sim --seed 1 --threads 1 -nospecify
GATE_TIMEOUT ?= 7200

define GATE_CMD
	@test -n "$$FLOW_HOME" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@command -v poppy > /dev/null || { echo "gate: poppy is not on PATH"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make equiv or make pnr"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@grep -q '^-f rtl/vtnr.f$$' $(GATE_ROOT)/dv/tb/tb.f || { echo "gate: dv/tb/tb.f no longer reads rtl/vtnr.f"; exit 1; }
	@{ printf '+define+%s\n' $(DEFINES_reduced) VTNR_GATE_LEVEL; \
	   grep '_pkg\.sv$$' $(GATE_ROOT)/rtl/vtnr.f; \
	   echo rtl/vtnr_ram_sp_model.sv; \
	   echo rtl/vtnr_ram_1r1w_model.sv; \
	   echo $(CURDIR)/syn/vtnr_macro_models.sv; \
	   echo $(CURDIR)/syn/vtnr_gate_check.sv; \
	   echo $(abspath $(GATE_NETLIST)); \
	   ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v; \
	   grep -v '^-f rtl/vtnr.f$$' $(GATE_ROOT)/dv/tb/tb.f; } > $(GATE_LIST)
	@failed=0; \
	for test in $(GATE_TESTS); do \
	  args=$$(awk -v name=$$test '$$1 == name && $$2 == "dv/tb/tb.f" { $$1 = $$2 = $$3 = ""; print; found = 1 } \
	          END { exit !found }' $(GATE_ROOT)/dv/tests/top.list) || { echo "gate: $$test is not in dv/tests/top.list"; exit 1; }; \
	  log=$(abspath $(GATE_DIR))/$$test.log; \
	  start=$$(date +%s); \
	  (cd $(GATE_ROOT) && timeout $(GATE_TIMEOUT) $(GATE_SIM) -f $(GATE_LIST) --top tb_top $$args) > $$log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -q -E '^(ERROR|%Error)' $$log \
	     && grep -q '^RESULT gate_known_controls .* PASS$$' $$log; then \
	    echo "gate: $$test passed in $$seconds s"; \
	  else \
	    echo "gate: $$test FAILED (exit $$status) in $$seconds s, log in $$log"; failed=1; \
	  fi; \
	  grep '^RESULT' $$log | sed 's/^/  /'; \
	done; \
	exit $$failed
endef
