# =============================================================================
# mutants.mk : draw and run the RTL mutants
# =============================================================================

MUTANTS_DIR  := dv/mutants
MUTANTS_JOBS ?= $(JOBS)

.PHONY: mutants mutants-draw

# writes the table once, later calls only append replacements
mutants-draw:
	$(PYTHON) $(MUTANTS_DIR)/draw.py

mutants:
	$(PYTHON) $(MUTANTS_DIR)/run.py --jobs $(MUTANTS_JOBS)
