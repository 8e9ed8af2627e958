# =============================================================================
# synth.tcl
# Slow-corner synthesis of mtn_mimo or one unit
# =============================================================================

# Usage: gatesyn tools/synth.tcl [top [output folder]]
# SYNTH_SDC replaces the block constraints, SYNTH_PARAMS (name=value ..) sets
# parameters of the top module, SYNTH_STAGES keeps the stages for the
# equivalence checker and SYNTH_FILE_LIST reads a unit that mtn_mimo does not
# instantiate yet from its own file list.
set top    [expr {[llength $argv] > 0 ? [lindex $argv 0] : "mtn_mimo"}]
set outdir [expr {[llength $argv] > 1 ? [lindex $argv 1] : "build/syn"}]
if {$top ne "mtn_mimo"} {
  set outdir [file join $outdir $top]
}
file mkdir $outdir

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set sdc_file [env_or SYNTH_SDC syn/mtn_mimo.sdc]
set params   [env_or SYNTH_PARAMS ""]
set stages   [env_or SYNTH_STAGES ""]
set filelist [env_or SYNTH_FILE_LIST rtl/mtn_mimo.f]

# =============================================================================
# Libraries
# =============================================================================

set platform [file join $env(FLOW_HOME) platforms asap7]
set nldm     [file join $platform lib NLDM]

set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macro_libs {
  fakeregfile_64x64.lib
}

# The first file sets the time unit, so the macros come last
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty [file join $nldm $lib]
}

# =============================================================================
# Sources
# =============================================================================

# Expand a file list: nested -f, +incdir+ and plain files
proc read_file_list {list_file} {
  set handle [open $list_file r]
  set words  [regsub -all {//[^\n]*} [read $handle] ""]
  close $handle

  set pending ""
  foreach word $words {
    if {$pending eq "-f"} {
      read_file_list $word
      set pending ""
    } elseif {$word eq "-f"} {
      set pending "-f"
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] "+"] {
        if {$dir ne ""} {
          read_rtl -include $dir
        }
      }
    } else {
      read_rtl $word
    }
  }
}

set param_args {}
foreach param $params {
  lappend param_args -parameter $param
}
read_rtl -define MTN_RAM_MACROS -define SYNTHESIS -top $top {*}$param_args
read_file_list $filelist

set_design_rules -same_polarity

# The whole block keeps each unit as a module with the ports of its text,
# built where it stands with the times of the whole block, so that the
# equivalence checker and the gate-level run can take the netlist unit by
# unit.
set units {
  mtn_registers mtn_scheduler mtn_dma mtn_gram mtn_hbuf mtn_monitor
  mtn_neumann mtn_cholesky mtn_former mtn_apply mtn_demapper mtn_normalizer
  mtn_covariance mtn_whiten
}
if {$top eq "mtn_mimo"} {
  set_keep_hierarchy -in_place {*}$units
}

# Arrays past the layout flow's 4,096 bits are built from registers here so
# that the whole design is timed; report_memories lists them.
set_memory_limit 1048576
set_reset_inputs rst_ni
set_thread_count [env_or SYNTH_THREADS 1]

# =============================================================================
# Constraints and build
# =============================================================================

link_design $top
read_sdc $sdc_file

if {$stages ne ""} {
  file mkdir $stages
  synthesize -stages $stages
} else {
  synthesize
}

# =============================================================================
# Outputs
# =============================================================================

write_netlist [file join $outdir $top.v]

report_results
report_design_area
report_checks -path_count 10
report_estimate -path_count 4
report_memories
