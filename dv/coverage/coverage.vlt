`verilator_config
// =============================================================================
// coverage.vlt : coverage exclusions, given to coverage builds only
// =============================================================================

// ===========================================================================
// Code outside the design
// ===========================================================================

// Testbenches, models and the simulator's own std package
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"

// ===========================================================================
// Arms whose only statement is a return
// ===========================================================================

// The simulator counts an if or case arm, or a function body, whose only
// statement is a return as never taken, even when it runs, and likewise the
// branch points of such an if chain. Each of these points is left out here
// until its function assigns a result variable instead.

// clamp_pos, the if chain of three clamp arms and its branch points
coverage_off -file "rtl/vtnr_cache_port.sv" -lines 78-83
coverage_off -file "rtl/vtnr_cache_post.sv" -lines 70-75
