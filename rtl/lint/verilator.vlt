`verilator_config
// =============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants and type fields are shared by every unit, and a unit
// uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/vtnr_pkg.sv"

// geom_of reads only the size and block fields of the register set it is
// given, and takes the whole set so that every caller passes the same type.
lint_off -rule UNUSEDSIGNAL -file "*/vtnr_pkg.sv" -match "*function variable*'cfg'*"

// The estimator ports of the cache and the DMA have no user in this build,
// which has no estimators or composer.
lint_off -rule UNUSEDSIGNAL -file "*/vtnr_top.sv" -match "*'est_*"
lint_off -rule UNUSEDSIGNAL -file "*/vtnr_top.sv" -match "*'rd_req_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/vtnr_top.sv" -match "*'rd_valid'*"
