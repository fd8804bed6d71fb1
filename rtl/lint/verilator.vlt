`verilator_config
// =============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants and type fields are shared by every unit, and a unit
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/vtnr_pkg.sv"
