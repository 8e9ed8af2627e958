# =============================================================================
# port_clock.tcl
# Port delays referred to the built clock tree
# =============================================================================

# Sourced by the flow after CTS. The flow's timing repair of that step is
# skipped (SKIP_CTS_REPAIR_TIMING in config.mk) and runs at the end of this
# script instead, so that it repairs against the moved port delays and the
# reset checks.
source [file join [file dirname [info script]] reset_checks.tcl]

estimate_parasitics -placement

# =============================================================================
# Reference register
# =============================================================================

# The latest clock arrival over both corners is that of WC and the earliest
# that of BC. The register closest to the mean of both stands for the
# neighbouring units' registers.
set latencies {}
set late_sum  0.0
set early_sum 0.0
foreach pin [all_registers -clock_pins] {
  set late  [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {![string is double -strict $late] || ![string is double -strict $early]} {
    continue
  }
  lappend latencies [list $pin $late $early]
  set late_sum  [expr {$late_sum + $late}]
  set early_sum [expr {$early_sum + $early}]
}
if {[llength $latencies] == 0} {
  error "port_clock: no register clock pin with a clock arrival"
}
set late_mean  [expr {$late_sum / [llength $latencies]}]
set early_mean [expr {$early_sum / [llength $latencies]}]

set best_distance inf
foreach entry $latencies {
  lassign $entry pin late early
  set distance [expr {abs($late - $late_mean) + abs($early - $early_mean)}]
  if {$distance < $best_distance} {
    set best_distance $distance
    set ::port_clock_reference $pin
    set reference_late  $late
    set reference_early $early
  }
}

puts [format "port_clock: %d clock pins, mean latency %.1f ps at WC and %.1f ps at BC" \
  [llength $latencies] $late_mean $early_mean]
puts [format "port_clock: reference %s at %.1f ps and %.1f ps" \
  [get_full_name $::port_clock_reference] $reference_late $reference_early]

# =============================================================================
# Port delays
# =============================================================================

# The budgets stay those of layout.sdc. They are read back from the written
# constraints, and each delay on clk_port is set again on clk, counted from
# the clock at the reference pin.
set sdc_file [file join $::env(OBJECTS_DIR) port_clock_before.sdc]
write_sdc -no_timestamp $sdc_file
set handle [open $sdc_file r]
set text [regsub -all {\\\n\s*} [read $handle] " "]
close $handle

set port_clock_old {-clock [get_clocks {clk_port}]}
set port_clock_new {-clock [get_clocks {clk}] -reference_pin $::port_clock_reference}
set moved {}
foreach line [split $text "\n"] {
  if {[regexp {^set_(input|output)_delay } $line] && [string first $port_clock_old $line] >= 0} {
    lappend moved [string map [list $port_clock_old $port_clock_new] $line]
  }
}
if {[llength $moved] == 0} {
  error "port_clock: no port delay on clk_port in $sdc_file"
}

unset_input_delay  -clock clk_port [all_inputs]
unset_output_delay -clock clk_port [all_outputs]
foreach command $moved {
  eval $command
}
puts "port_clock: [llength $moved] port delays referred to the reference pin"

# =============================================================================
# Reset timing
# =============================================================================

# The reset net has had its buffers since the resizer's repair, so the false
# path of layout.sdc ends here. The constraints written after this step, and
# every later stage, time recovery and removal from rst_ni.
unset_path_exceptions -from [get_ports rst_ni]
puts "port_clock: rst_ni timed from here on"

# =============================================================================
# Timing repair of the CTS step
# =============================================================================

repair_timing_helper
detailed_placement
check_placement -verbose

estimate_parasitics -placement
append_reset_checks [file join $::env(REPORTS_DIR) 4_cts_final.rpt] cts
