# =============================================================================
# pnr_unit_ports.tcl : mark or release the drivers of unit ports
# =============================================================================

proc set_port_driver_touch {mod_net value} {
  set drivers 0
  if {$mod_net eq "NULL" || $mod_net eq ""} {
    return 0
  }
  foreach iterm [$mod_net getITerms] {
    if {[$iterm getIoType] eq "OUTPUT"} {
      [$iterm getInst] setDoNotTouch $value
      incr drivers
    }
  }
  return $drivers
}

# Every bit of a unit port, on the side that drives it
proc set_unit_port_drivers {value} {
  set drivers 0
  foreach mod_inst [[ord::get_db_block] getModInsts] {
    foreach mod_iterm [$mod_inst getModITerms] {
      set child_term [$mod_iterm getChildModBTerm]
      if {[$child_term getIoType] eq "OUTPUT"} {
        incr drivers [set_port_driver_touch [$child_term getModNet] $value]
      } else {
        incr drivers [set_port_driver_touch [$mod_iterm getModNet] $value]
      }
    }
  }
  return $drivers
}
