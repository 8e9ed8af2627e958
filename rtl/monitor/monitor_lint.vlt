// =============================================================================
// monitor_lint.vlt
// Lint waivers for the conditioning monitor
// =============================================================================

`verilator_config

// The assertion macros read rst_ni in disable iff, which is simulation only
lint_off -rule SYNCASYNCNET -file "*rtl/monitor/*"

// The monitor reads only the template fields of the route from the job context
lint_off -rule UNUSEDSIGNAL -file "*rtl/monitor/mtn_monitor.sv" -match "*job_ctx_i*"

// A rows carry G as well, which reaches the inverse units on the G port
lint_off -rule UNUSEDSIGNAL -file "*rtl/monitor/mtn_monitor.sv" -match "*a_i*"
