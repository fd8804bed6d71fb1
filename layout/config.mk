# =============================================================================
# config.mk : layout of vtnr_top on ASAP7
# =============================================================================

export DESIGN_NAME     = vtnr_top
export DESIGN_NICKNAME = vtnr_top
export PLATFORM        = asap7
export CORNER          = WC

# The netlist comes from synthesis. NETLIST and LAYOUT_DIR are set by the
# make target that calls the flow.
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE            = $(LAYOUT_DIR)/vtnr.sdc

# =============================================================================
# Corners
# =============================================================================

# Setup is closed at the slow corner and hold at both. The macro views hold a
# single corner, so they are read at both.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# RAM macros
# =============================================================================

# The macros that the RAM wrappers can choose
MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
         fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no layout of their own, only abstracts
export GDS_ALLOW_EMPTY  = fake.*

# Each macro keeps 10 um of room on every side, the platform's halo.
export MACRO_PLACE_HALO = 10 10

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.55

# Pins are kept 1 um apart and the core 10 um inside the die, so that the 840
# port bits and their buffers have room. layout/pins.tcl keeps pins off the
# edge segments that face a macro.
export CORE_MARGIN          = 10
export PLACE_PINS_ARGS      = -min_distance 1
export PRE_IO_PLACEMENT_TCL = $(LAYOUT_DIR)/pins.tcl

# With the units kept, the macro placer lines the die edges with macros, and
# excluding every edge in front of them left 711 places for the 837 pins. Only
# macros closer to the die than the core margin then exclude an edge.
ifeq ($(OPENROAD_HIERARCHICAL),1)
export PIN_MACRO_REACH = 10

# A driver copied to split the loads of a unit output stays inside the unit,
# and the loads left to the original lose their driver at the top level. The
# placer therefore keeps none of its timing repairs, and timing repair copies
# no gate.
export GPL_KEEP_OVERFLOW = 0
export SKIP_GATE_CLONING = 1
endif

# =============================================================================
# Timing repair
# =============================================================================

# Repair aims a little above zero, because it works on parasitics estimated
# from the global route and the slacks are judged after extraction.
export HOLD_SLACK_MARGIN  = 5
export SETUP_SLACK_MARGIN = 20

# Slew and capacitance repair also aims below the cell limits, because wires
# routed in detail come out longer than their global-route estimates. With a
# slew margin of 20% two read-address nets of the warp's macro arrays, each
# on a buffer inserted by timing repair, still ended 14 and 23 ps over their
# 320 ps limit after detailed routing.
export SLEW_MARGIN = 35
export CAP_MARGIN  = 10

# Worst paths of each corner, written beside the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corners.tcl
