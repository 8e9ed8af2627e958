// =============================================================================
// gram_lint.vlt
// Lint waivers for the Gram array unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared package that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"

// The FIFO count bound is constant at a depth of 2**n
lint_off -rule CMPCONST -file "*rtl/common/mtn_fifo.sv"

// The assertion macros sample rst_ni in disable iff, which lint reads as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/gram/*" -match "*rst_ni*"

// The RAM wrapper reads its bit count only when macros are mapped
lint_off -rule UNUSEDPARAM -file "*rtl/common/mtn_ram_1r1w.sv"
