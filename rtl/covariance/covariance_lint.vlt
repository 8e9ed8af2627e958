// =============================================================================
// covariance_lint.vlt
// Lint waivers for the covariance factor unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared packages that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_lut_pkg.sv"

// The macro mapping parameters are unused when the RAM is built from flops
lint_off -rule UNUSEDPARAM -file "*rtl/common/mtn_ram_1r1w.sv"

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/covariance/*"

// The flop build of the RAM wrapper has no reset, and without assertions
// nothing else reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mtn_ram_1r1w.sv" -match "*rst_ni*"

// Lanes and banks at the ends of the array compare their own index against
// steps whose range makes the result constant there
lint_off -rule CMPCONST -file "*rtl/covariance/mtn_cov_lane.sv"
lint_off -rule UNSIGNED -file "*rtl/covariance/mtn_cov_lane.sv"
lint_off -rule CMPCONST -file "*rtl/covariance/mtn_cov_rbuf.sv"
lint_off -rule UNSIGNED -file "*rtl/covariance/mtn_cov_linv.sv"

// The top level does not instantiate the unit yet, so the full-design run
// reads its package without a user
lint_off -rule UNUSEDPARAM -file "*rtl/covariance/mtn_cov_pkg.sv"
