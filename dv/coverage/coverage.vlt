// =============================================================================
// coverage.vlt
// Coverage scope: shipped RTL only
// =============================================================================

`verilator_config

// Testbenches, models and macro stand-ins
coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
