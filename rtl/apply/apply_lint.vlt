// =============================================================================
// apply_lint.vlt
// Lint waivers for the filter application unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared package that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/apply/mtn_apply.sv"
