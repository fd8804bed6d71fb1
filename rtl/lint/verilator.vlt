`verilator_config
// =============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants and type fields are shared by every unit, and a unit
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/vtnr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/vtnr_cache_pkg.sv"

// geom_of reads only the size and block fields of the register set it is
// given, and takes the whole set so that every caller passes the same type.
lint_off -rule UNUSEDSIGNAL -file "*/vtnr_pkg.sv" -match "*function variable*'cfg'*"
