# =============================================================================
# pins.tcl : keep port pins off the edges in front of macros
# =============================================================================

# Sourced before pin placement, when the macros are already placed. Every edge
# segment that faces a macro closer to the die edge than pin_macro_reach is
# excluded, so that no port wire has to pass between a macro and the die edge,
# where the macros' M4 pins and supply wires leave it little room.
set pin_macro_reach  25.0
set pin_macro_margin 5.0
if {[info exists ::env(PIN_MACRO_REACH)]} {
  set pin_macro_reach $::env(PIN_MACRO_REACH)
}

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]

set die_left   [expr {double([$die xMin]) / $dbu}]
set die_bottom [expr {double([$die yMin]) / $dbu}]
set die_right  [expr {double([$die xMax]) / $dbu}]
set die_top    [expr {double([$die yMax]) / $dbu}]

# =============================================================================
# Segments facing each macro
# =============================================================================

set segments [dict create bottom {} top {} left {} right {}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box    [$inst getBBox]
  set left   [expr {double([$box xMin]) / $dbu - $pin_macro_margin}]
  set right  [expr {double([$box xMax]) / $dbu + $pin_macro_margin}]
  set bottom [expr {double([$box yMin]) / $dbu - $pin_macro_margin}]
  set top    [expr {double([$box yMax]) / $dbu + $pin_macro_margin}]

  if {[expr {double([$box yMin]) / $dbu - $die_bottom}] < $pin_macro_reach} {
    dict lappend segments bottom [list $left $right]
  }
  if {[expr {$die_top - double([$box yMax]) / $dbu}] < $pin_macro_reach} {
    dict lappend segments top [list $left $right]
  }
  if {[expr {double([$box xMin]) / $dbu - $die_left}] < $pin_macro_reach} {
    dict lappend segments left [list $bottom $top]
  }
  if {[expr {$die_right - double([$box xMax]) / $dbu}] < $pin_macro_reach} {
    dict lappend segments right [list $bottom $top]
  }
}

# =============================================================================
# Merged exclusions
# =============================================================================

set exclude_args {}

dict for {edge spans} $segments {
  if {$edge in {bottom top}} {
    set edge_length [expr {$die_right - $die_left}]
  } else {
    set edge_length [expr {$die_top - $die_bottom}]
  }

  set merged {}
  foreach span [lsort -real -index 0 $spans] {
    lassign $span low high
    if {[llength $merged] > 0 && $low <= [lindex $merged end 1]} {
      set last [lindex $merged end]
      lset merged end [list [lindex $last 0] [expr {max([lindex $last 1], $high)}]]
    } else {
      lappend merged [list $low $high]
    }
  }
  foreach span $merged {
    set low  [expr {int(floor(max(0.0, [lindex $span 0])))}]
    set high [expr {int(ceil(min($edge_length, [lindex $span 1])))}]
    lappend exclude_args -exclude "${edge}:${low}-${high}"
  }
}

puts "pins.tcl: [expr {[llength $exclude_args] / 2}] edge segments face macros and are excluded"
puts "pins.tcl: $exclude_args"

if {[info exists ::env(PLACE_PINS_ARGS)]} {
  set ::env(PLACE_PINS_ARGS) [concat $::env(PLACE_PINS_ARGS) $exclude_args]
} else {
  set ::env(PLACE_PINS_ARGS) $exclude_args
}
