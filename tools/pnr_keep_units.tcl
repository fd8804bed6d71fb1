# =============================================================================
# pnr_keep_units.tcl : keep unit ports through layout
# =============================================================================

# Repair may not add or remove ports of the kept units, so that the routed
# netlist can be proved unit by unit against the RTL.
set_opt_config -keep_module_ports 1
