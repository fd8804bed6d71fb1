# =============================================================================
# equiv.mk : equivalence of the netlist to the RTL by eqcheck, unit by unit
# =============================================================================

# The design is synthesized again by tools/synth.tcl with the settings of
# synth-reduced, but with every child of vtnr_top kept as a module whose ports
# are those of its source (tools/equiv_synth.tcl). tools/equiv_units.py then
# proves each unit module against a gatesyn reference of the same module, and
# vtnr_top against a reference in which the units are black boxes. Registers
# are related through the reset, which the RTL needs to reach a known state.
# The children of the units in EQ_SPLIT are kept as units of their own, and
# their parent is proved with them as black boxes. A module kept in this way
# is kept wherever it is placed. vtnr_composer is split because as one unit of
# some 256,000 cells it gave no answer in 1,800 s. vtnr_composer_refine and
# vtnr_input are split because, whole, they gave no answer in 4,800 s.
# vtnr_coarse is split because, whole, it gave no answer in the 2,792 s of a
# run without hints or the 3,139 s of one with them, after which both runs
# were stopped. Split, its six modules were proved in 200 s or less each. The
# modules in EQ_INLINE stay inside their parents, because the FIFO is placed
# with many sets of parameters across the design.
# The units in EQ_HINT_UNITS are synthesized again on their own, with the
# parameters of each placement, the units they hold as black boxes and the
# clock alone as a constraint, and the stages of that run guide their jobs.
# The stages of the whole build describe the flat top. The SAD arrays gave no
# answer in 3,360 s without hints. Without hints vtnr_input was proved in 41 s
# on one thread and gave no answer in 600 s on two, on the same inputs, and
# its routed netlist gave no answer in 900 s on one, because eqcheck has to
# find by itself the register bits that synthesis merged, fixed or dropped.
# With hints each of these was proved in 12 s or less.
# EQ_ONLY names the units to check again, and a pass then covers these alone.
EQ_DIR          = $(BUILD)/eq
EQ_SIZE         ?= reduced
EQ_SYN_OUT      = $(SYN_DIR)/$(EQ_SIZE)_units
EQ_SPLIT        ?= vtnr_composer vtnr_composer_refine vtnr_input vtnr_coarse
EQ_INLINE       ?= vtnr_fifo
EQ_HINT_UNITS   ?= vtnr_sad_array vtnr_input
EQ_CLOCK_PERIOD = $(shell sed -n 's/^set clock_period *//p' syn/vtnr.sdc)
EQ_CHILDREN     = sed -n 's/^  \(vtnr_[a-z0-9_]*\) \(u_[a-z0-9_]* (\|\#(\)$$/\1/p'
EQ_UNITS        = $(shell $(EQ_CHILDREN) $(addprefix $(SOURCE_ROOT)/rtl/,$(TOP).sv $(addsuffix .sv,$(EQ_SPLIT))) \
                    | awk '!seen[$$0]++' $(if $(EQ_INLINE),| grep -vxF $(addprefix -e ,$(EQ_INLINE))) | paste -sd, -)
EQ_ONLY         ?=
EQ_JOBS         ?= 2
EQ_THREADS      ?= 1
EQ_WALL_S       ?= 4800
EQ_RSS_GB       ?= 5
EQ_RESET_CYCLES ?= 2
EQ_LIB_DIR      = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_MACROS       = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
                  fakeregfile_64x64 fakeregfile_32x46
EQ_CELL_LIBS    = asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# EQ_NETLIST names a netlist that keeps the units, such as the routed one of
# make pnr, to be proved in place of a new synthesis. Its nets that lost their
# driver, at the top or in a unit that holds kept units, and feed only unit
# input bits that no cell reads are first connected again as in EQ_LAID_OUT,
# the netlist that was laid out (tools/equiv_unread.py).
EQ_NETLIST      ?=
EQ_LAID_OUT     ?= $(EQ_SYN_OUT)/vtnr_top.v
EQ_RESTORED     = $(abspath $(EQ_DIR))/routed_restored.v
EQ_PROVED       = $(if $(EQ_NETLIST),$(EQ_RESTORED),$(EQ_SYN_OUT)/vtnr_top.v)

define EQ_GIVEN_CMD
@test -s $(EQ_NETLIST) || { echo "eqcheck: FAILED, $(EQ_NETLIST) is missing"; exit 1; }
	@test -s $(EQ_LAID_OUT) || { echo "eqcheck: FAILED, $(EQ_LAID_OUT), the netlist that was laid out, is missing"; exit 1; }
	@echo "eqcheck: netlist $(EQ_NETLIST), no synthesis"
	@mkdir -p $(EQ_DIR)
	$(PYTHON) tools/equiv_unread.py --routed $(EQ_NETLIST) --laid-out $(EQ_LAID_OUT) --top $(TOP) \
	  --out $(EQ_RESTORED)
endef

define EQ_SYNTH_CMD
@mkdir -p $(EQ_SYN_OUT)
	@rm -rf $(EQ_SYN_OUT)/vtnr_top.v $(EQ_SYN_OUT)/stages
	@echo "eqcheck: synthesis with the units kept, $(EQ_SIZE) size, RTL in $(SOURCE_ROOT)/rtl, log in $(EQ_SYN_OUT)/synth.log"
	@start=$$(date +%s); \
	  gatesyn tools/equiv_synth.tcl $(EQ_SYN_OUT) $(SYN_THREADS) $(SOURCE_ROOT) $(EQ_UNITS) \
	    $(SYN_DEFINES_$(EQ_SIZE)) > $(EQ_SYN_OUT)/synth.log 2>&1; \
	  status=$$?; \
	  echo "eqcheck: synthesis wall time $$(( $$(date +%s) - start )) s" | tee -a $(EQ_SYN_OUT)/synth.log; \
	  if [ $$status -ne 0 ]; then tail -30 $(EQ_SYN_OUT)/synth.log; echo "eqcheck: FAILED, gatesyn exited $$status"; exit 1; fi
	@test -s $(EQ_SYN_OUT)/vtnr_top.v || { echo "eqcheck: FAILED, $(EQ_SYN_OUT)/vtnr_top.v is missing"; exit 1; }
	@if grep -E "SV-014|FLOW-085|FLOW-086" $(EQ_SYN_OUT)/synth.log; then \
	  echo "eqcheck: FAILED, a unit could not be kept with the ports of its source"; exit 1; fi
endef

define EQ_CMD
	@test -n "$$FLOW_HOME" || { echo "eqcheck: FLOW_HOME is not set"; exit 1; }
	@command -v eqcheck > /dev/null || { echo "eqcheck: eqcheck is not on PATH"; exit 1; }
	@command -v gatesyn > /dev/null || { echo "eqcheck: gatesyn is not on PATH"; exit 1; }
	@test -n "$(EQ_UNITS)" || { echo "eqcheck: no unit was found in $(SOURCE_ROOT)/rtl/vtnr_top.sv"; exit 1; }
	@test -n "$(EQ_CLOCK_PERIOD)" || { echo "eqcheck: no clock period was found in syn/vtnr.sdc"; exit 1; }
	$(if $(EQ_NETLIST),$(EQ_GIVEN_CMD),$(EQ_SYNTH_CMD))
	$(PYTHON) tools/equiv_units.py --netlist $(EQ_PROVED) --top $(TOP) --units $(EQ_UNITS) \
	  --source-root $(SOURCE_ROOT) $(addprefix --define ,$(SYN_DEFINES_$(EQ_SIZE))) \
	  $(addprefix --cell-lib ,$(addprefix $(EQ_LIB_DIR)/,$(EQ_CELL_LIBS))) \
	  $(addprefix --macro-lib ,$(addprefix $(EQ_LIB_DIR)/,$(addsuffix .lib,$(EQ_MACROS)))) \
	  --work $(abspath $(EQ_DIR)) --reset-cycles $(EQ_RESET_CYCLES) --jobs $(EQ_JOBS) \
	  --threads $(EQ_THREADS) --wall $(EQ_WALL_S) --rss $(EQ_RSS_GB) $(if $(EQ_ONLY),--only $(EQ_ONLY)) \
	  $(if $(EQ_HINT_UNITS),--hint-units $(shell echo $(EQ_HINT_UNITS) | tr ' ' ,) \
	    --clock-period $(EQ_CLOCK_PERIOD) --syn-threads $(SYN_THREADS))
endef
