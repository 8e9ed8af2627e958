// =============================================================================
// normalizer_lint.vlt
// Lint waivers for the precoder normalizer unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared packages that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_lut_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/normalizer/mtn_norm_pkg.sv"

// The assertion macros sample rst_ni in disable iff, which lint reads as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/normalizer/*" -match "*rst_ni*"

// Each part reads only its own fields of the job context, the filter
// information and the bank constants
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_samples.sv" -match "*job_ctx_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_samples.sv" -match "*entry_const*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_normalizer.sv" -match "*job_ctx_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_scale.sv" -match "*info_q*"

// The square-root unit is shared with the Cholesky array, whose square root
// and shift outputs the normalizer does not need
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_scale.sv" -match "*root_sqrt*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_scale.sv" -match "*root_shift*"

// The block index and the report queue state feed only the checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_samples.sv" -match "*re_block_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/normalizer/mtn_norm_scale.sv" -match "*queue_*"
