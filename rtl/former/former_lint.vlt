// =============================================================================
// former_lint.vlt
// Lint waivers for the filter former unit run
// =============================================================================

`verilator_config

// A unit run sees only the part of the shared package that this unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mtn_pkg.sv"

// The macro mapping parameters are unused when the RAM is built from flops
lint_off -rule UNUSEDPARAM -file "*rtl/common/mtn_ram_1r1w.sv"

// The former reads N, M, Es, the noise, the load step and the direction of a
// job
lint_off -rule UNUSEDSIGNAL -file "*rtl/former/mtn_former.sv" -match "*job_ctx_i*"

// G rows carry A and the row tag as well, which the former does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/former/mtn_g_store.sv" -match "*g_i*"

// The last flag of the product pipeline tag is used only at the read port
lint_off -rule UNUSEDSIGNAL -file "*rtl/former/mtn_product_stage.sv" -match "*coef_tag*"

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/former/*"

// The flop build of the RAM wrapper has no reset, and without assertions
// nothing else reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mtn_ram_1r1w.sv" -match "*rst_ni*"
