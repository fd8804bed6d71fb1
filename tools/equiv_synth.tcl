# =============================================================================
# equiv_synth.tcl : synth.tcl with the named units kept as modules
# =============================================================================

# Usage: gatesyn tools/equiv_synth.tcl OUT_DIR THREADS SOURCE_ROOT UNITS [NAME=VALUE ..]
# UNITS is a comma-separated list of modules. Everything else is passed to
# tools/synth.tcl unchanged, so libraries, constraints, settings and reports
# are those of make synth.

if {[llength $argv] < 4} {
  error "usage: gatesyn tools/equiv_synth.tcl OUT_DIR THREADS SOURCE_ROOT UNITS \[NAME=VALUE ..\]"
}
set equiv_units [split [lindex $argv 3] ,]
set argv [lreplace $argv 3 3]

# The hierarchy must be named after the sources are read and before they are
# linked, which happens inside synth.tcl, so read_rtl is wrapped here rather
# than the script copied. With -ports nothing is optimised across a unit
# border, and each unit keeps the ports of its source.
rename read_rtl read_rtl_flat
proc read_rtl {args} {
  read_rtl_flat {*}$args
  set_keep_hierarchy -ports {*}$::equiv_units
}

source [file join [file dirname [info script]] synth.tcl]
