# =============================================================================
# mutants.mk : draw and run the RTL mutants
# =============================================================================

MUTANTS_DIR       := dv/mutants
MUTANTS_JOBS      ?= $(JOBS)
MUTANTS_CACHE     ?= ccache
MUTANTS_CACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: mutants mutants-draw

# writes the table once, later calls only append replacements
mutants-draw:
	$(PYTHON) $(MUTANTS_DIR)/draw.py

# The mutant builds share one compiler cache (MUTANTS_CACHE empty builds
# without it). Every build writes its headers just before compiling them, so
# their file times are left out of the check, and the precompiled header needs
# its macros left out as well.
mutants:
	OBJCACHE=$(MUTANTS_CACHE) CCACHE_DIR=$(MUTANTS_CACHE_DIR) \
	  CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime \
	  $(PYTHON) $(MUTANTS_DIR)/run.py --jobs $(MUTANTS_JOBS)
