# =============================================================================
# formal.mk : proofs of the small units
# =============================================================================

FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_PROOFS := fifo fifo_ram dma_split dma_arb dma_pool seq_slots median fine_search fine_load \
                 composer_front composer_refine seq cache_slots spatial
FORMAL_JOBS   ?= 2
FORMAL_TOOLS  := sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla

.PHONY: formal formal-tools $(addprefix formal-,$(FORMAL_PROOFS))

# every proof runs before the table, so one failure still shows all results
# (sby finds the files of a proof from its own folder)
formal: formal-tools
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-$$proof || status=1; \
	done; \
	$(PYTHON) $(FORMAL_DIR)/summary.py $(FORMAL_BUILD) || status=1; \
	exit $$status

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; \
	done

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && sby -f -j $(FORMAL_JOBS) --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby \
	  > $(abspath $(FORMAL_BUILD))/$*.log 2>&1 \
	  || { grep -E "summary|DONE" $(abspath $(FORMAL_BUILD))/$*.log; exit 1; }
	@grep -E "DONE" $(FORMAL_BUILD)/$*.log
