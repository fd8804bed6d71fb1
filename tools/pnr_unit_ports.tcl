# =============================================================================
# pnr_unit_ports.tcl : mark or release the drivers of unit ports
# =============================================================================

proc is_tie_cell {inst} {
  return [string match "TIE*" [[$inst getMaster] getName]]
}

# A driver that is a tie, or a buffer fed by one, gives a constant
proc drives_constant {inst} {
  if {[is_tie_cell $inst]} {
    return 1
  }
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL" || [$iterm getIoType] ne "INPUT"} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      return 0
    }
    foreach source [$net getITerms] {
      if {[$source getIoType] eq "OUTPUT" && ![is_tie_cell [$source getInst]]} {
        return 0
      }
    }
  }
  return 1
}

# A driver whose loads all sit in its own module, and which drives no port of
# the block, feeds a port bit that nothing outside the unit reads
proc read_outside {inst iterm} {
  set net [$iterm getNet]
  if {$net eq "NULL"} {
    return 0
  }
  if {[llength [$net getBTerms]] > 0} {
    return 1
  }
  set module [$inst getModule]
  foreach load [$net getITerms] {
    if {[$load getIoType] eq "INPUT" && [[$load getInst] getModule] ne $module} {
      return 1
    }
  }
  return 0
}

proc set_port_driver_touch {mod_net value} {
  set drivers 0
  if {$mod_net eq "NULL" || $mod_net eq ""} {
    return 0
  }
  foreach iterm [$mod_net getITerms] {
    if {[$iterm getIoType] ne "OUTPUT"} {
      continue
    }
    set inst [$iterm getInst]
    if {!$value && ([drives_constant $inst] || ![read_outside $inst $iterm])} {
      continue
    }
    $inst setDoNotTouch $value
    incr drivers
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
