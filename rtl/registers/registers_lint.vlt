// =============================================================================
// registers_lint.vlt
// Lint waivers for the register file
// =============================================================================

`verilator_config

// The shared package holds parameters for every unit, most unused here
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"

// The assertion macros sample rst_ni in disable iff, which lint reads as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
