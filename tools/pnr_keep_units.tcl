# =============================================================================
# pnr_keep_units.tcl : keep unit ports through layout
# =============================================================================

source [file join [file dirname [info script]] pnr_unit_ports.tcl]

# Repair may not add or remove ports of the kept units, so that the routed
# netlist can be proved unit by unit against the RTL.
set_opt_config -keep_module_ports 1

# Every port gets a buffer or tie of its own, so that no output bit of a unit
# is left undriven behind a bit that carries the same signal.
set_opt_config -keep_port_buffers 1

# The floorplan removes logic whose outputs nobody reads. Across unit borders
# that takes the drivers of output bits that the next unit ignores, and leaves
# the port undriven. The driver of every unit port bit is held until the
# floorplan ends (pnr_release_units.tcl).
puts "keep_units: [set_unit_port_drivers 1] drivers of unit ports held"
