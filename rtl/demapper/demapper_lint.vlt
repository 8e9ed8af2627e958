// =============================================================================
// demapper_lint.vlt
// Lint waivers for the demapper unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared packages that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_lut_pkg.sv"

// The assertion macros sample rst_ni in disable iff, which lint reads as a
// synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/demapper/*" -match "*rst_ni*"

// The demapper reads only its own fields of the job context and group tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_demapper.sv" -match "*job_ctx_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_report.sv" -match "*tag_i*"

// Products of two normalized mantissas are never zero, so their zero flag
// after normalization is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/*" -match "*_norm'*"

// Rounding shifts keep the low bits of wider sums, the upper bits are sign
// or zero copies checked by assertions
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/*" -match "*_rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/*" -match "*scaled_round'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/*" -match "*code_frac_wide'*"

// scale_mant holds a 17-bit mantissa, bit 17 is always zero (asserted)
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_llr.sv" -match "*scale_mant_q*"

// The lane needs every held field but the low-mu flag, used by the parent
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_sinr_lane.sv" -match "*pre_i*"

// Without assertions (SYNTHESIS) a few signals feed nothing: the gain-row
// tag, the report queue ready, and the reset of modules without control state
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_sinr.sv" -match "*gain_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_report.sv" -match "*push_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_llr.sv" -match "*rst_ni*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_recip.sv" -match "*rst_ni*"

// The stage valids and the reciprocal's valid feed only the checks, which
// read just the stages they cover
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_llr.sv" -match "*stage_valid_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_recip.sv" -match "*valid_i*"

// The report carries erased layers as a mask, so the flag bit is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_report.sv" -match "*flags_i*"

// The pace functions of the packer each read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/mtn_llr_packer.sv" -match "*'pace'*"
