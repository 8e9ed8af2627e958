# =============================================================================
# unrouted.tcl
# Count signal nets without routing in a final DEF
# =============================================================================

# Usage: openroad -exit -no_init unrouted.tcl with DEF_FILE and REPORT_FILE set
set platform [file join $env(FLOW_HOME) platforms asap7]

read_lef [file join $platform lef asap7_tech_1x_201209.lef]
read_lef [file join $platform lef asap7sc7p5t_28_R_1x_220121a.lef]
read_lef [file join $platform lef fakeregfile_64x64.lef]
read_def $env(DEF_FILE)

# A net with two or more pins needs a wire. Power nets are special and skipped.
set signal_nets 0
set unrouted    {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set report [open $env(REPORT_FILE) w]
puts $report "signal nets $signal_nets"
puts $report "unrouted nets [llength $unrouted]"
foreach name $unrouted {
  puts $report "unrouted $name"
}
close $report
