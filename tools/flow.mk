# =============================================================================
# flow.mk : commands of the synthesis and simulation tools
# =============================================================================

# elaboration check: refuses latches, combinational loops, undriven and
# multiply driven nets
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/vtnr_macros.sv --empty-blackboxes -f $(RTL_F)

# log lines that fail elaboration: an array read that can pass the end
ELAB_REFUSED = \[SV-276\]

# four-state simulation of a testbench file list
SIM4_CMD = poppy sim --seed 1
SIM4_RANDOM_START = --two-state=random:1 --two-state-module vtnr_top
