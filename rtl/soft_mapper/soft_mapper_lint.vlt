// =============================================================================
// soft_mapper_lint.vlt
// Lint waivers for the soft mapper run
// =============================================================================

`verilator_config

// The unit reads the Cholesky package for the root path alone
lint_off -rule UNUSEDPARAM -file "*rtl/cholesky/mtn_chol_pkg.sv"
