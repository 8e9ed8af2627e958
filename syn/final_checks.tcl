# =============================================================================
# final_checks.tcl
# Reset checks appended to the final report
# =============================================================================

source [file join [file dirname [info script]] reset_checks.tcl]

append_reset_checks [file join $::env(REPORTS_DIR) 6_finish.rpt] finish
