// =============================================================================
// whiten_lint.vlt
// Lint waivers for the whitening array unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared packages that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_round_pkg.sv"

// The top level does not instantiate the array yet, so a run of the whole
// block leaves the package of the array unused
lint_off -rule UNUSEDPARAM -file "*rtl/whiten/mtn_whiten_pkg.sv"

// The macro mapping parameters are unused when the RAM is built from flops
lint_off -rule UNUSEDPARAM -file "*rtl/common/mtn_ram_1r1w.sv"

// The FIFO count bound is constant at a depth of 2**n
lint_off -rule CMPCONST -file "*rtl/common/mtn_fifo.sv"

// The issue tag travels whole, and each stage reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/whiten/*" -match "*tag*"

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/whiten/*"

// The flop build of the RAM wrapper has no reset, and without assertions
// nothing else reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mtn_ram_1r1w.sv" -match "*rst_ni*"
