// =============================================================================
// cholesky_lint.vlt
// Lint waivers for the Cholesky unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared packages that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_lut_pkg.sv"

// The assertion macros sample rst_ni in disable iff, which lint reads as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/cholesky/*" -match "*rst_ni*"
