# =============================================================================
# reset_checks.tcl
# Recovery and removal of rst_ni at each corner
# =============================================================================

# One section per check and corner, in the layout of the flow's reports, so
# that syn/pnr_report.py reads them as it reads the others. A corner with no
# such path leaves its section without a slack, which fails the report.
proc append_reset_checks {filename when} {
  if {![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0} {
    error "reset_checks: no corners in CORNERS"
  }
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set handle [open $filename a]
      puts $handle "\n=========================================================================="
      puts $handle "$when rst_ni $check $corner"
      puts $handle "--------------------------------------------------------------------------"
      close $handle
      report_checks -from [get_ports rst_ni] -path_group asynchronous -path_delay $delay \
        -corner $corner -fields {slew cap input net fanout} -format full_clock_expanded >> $filename
    }
  }
}
