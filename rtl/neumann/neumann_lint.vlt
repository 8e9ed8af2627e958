// =============================================================================
// neumann_lint.vlt
// Lint waivers for the Neumann unit
// =============================================================================

`verilator_config

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/neumann/*"

// The unit reads only the mode, the series length and Es from the job context
lint_off -rule UNUSEDSIGNAL -file "*rtl/neumann/mtn_neumann.sv" -match "*job_ctx_i*"

// A rows carry G and the G exponent, and G rows carry A and the tag, which
// arrive on the other port
lint_off -rule UNUSEDSIGNAL -file "*rtl/neumann/mtn_neumann_load.sv" -match "*a_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/neumann/mtn_neumann_load.sv" -match "*g_i*"
