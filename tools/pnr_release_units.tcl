# =============================================================================
# pnr_release_units.tcl : release unit port drivers after floorplan
# =============================================================================

source [file join [file dirname [info script]] pnr_unit_ports.tcl]

# Held drivers cannot be sized or buffered, which ruins the timing of every
# port. From placement on, the module-port and port-buffer settings keep the
# ports whole. Drivers of constant bits, and of bits that no logic outside
# the unit reads, stay held, because repair otherwise disconnects the port.
puts "keep_units: [set_unit_port_drivers 0] drivers of unit ports released"
