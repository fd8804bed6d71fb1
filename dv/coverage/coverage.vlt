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
