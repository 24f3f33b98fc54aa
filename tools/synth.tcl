# ============================================================================
# synth.tcl : gatesyn synthesis with timing and cell reports
# ============================================================================
# gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR LIBERTY...

lassign $argv top filelist sdc outdir
set libraries [lrange $argv 4 end]

# ============================================================================
# File list reader
# ============================================================================
# gatesyn reads no .f file in a script, so the list is expanded here: -f paths
# count from the current folder and -F paths from the list's own folder.
proc read_list {path relative} {
  global sources includes parameters
  set base [expr {$relative ? [file dirname $path] : "."}]
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -f { incr i; read_list [lindex $words $i] 0 }
      -F { incr i; read_list [file join $base [lindex $words $i]] 1 }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend includes [file join $base $dir] }
        }
      }
      -I* { lappend includes [file join $base [string range $word 2 end]] }
      -G* { lappend parameters [string range $word 2 end] }
      default { lappend sources [file join $base $word] }
    }
  }
}

set sources {}
set includes {}
set parameters {}
read_list $filelist 0

# ============================================================================
# Read
# ============================================================================
# The first Liberty file sets the time unit, so the macros come last.
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
}

set options [list -top $top]
foreach dir $includes { lappend options -include $dir }
foreach parameter $parameters { lappend options -parameter $parameter }
read_rtl {*}$options {*}$sources
set_reset_inputs rst_n
set_design_rules -same_polarity
link_design $top
read_sdc $sdc

# ============================================================================
# Build
# ============================================================================
# SYNTH_STAGES=1 also writes the inner stages that guide the equivalence
# check. They leave the netlist as it is.
set build_options [list -effort 2]
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES)} {
  lappend build_options -stages $outdir/stages
}
synthesize {*}$build_options
write_netlist $outdir/$top.v

# ============================================================================
# Reports
# ============================================================================
report_results > $outdir/results.rpt
report_checks -path_count 10 > $outdir/timing.rpt
report_cell_usage -flat > $outdir/cells.rpt
report_checks -from [get_ports rst_n] -path_count 3 > $outdir/reset.rpt

set handle [open $outdir/results.rpt]
set results [read $handle]
close $handle
regexp -line {^cells (\d+)} $results -> cells
regexp -line {^registers (\d+)} $results -> registers

# Reset release, timed like any other input
set handle [open $outdir/reset.rpt]
set reset_paths [read $handle]
close $handle
if {![regexp -line {^Endpoint .*, slack (-?[0-9.]+)} $reset_paths -> reset_slack]} {
  error "no timed path from rst_n in $outdir/reset.rpt"
}

set handle [open $outdir/summary.txt w]
puts $handle [format "%-24s %s" "worst setup slack (ps)" [format %.1f [worst_slack -max]]]
puts $handle [format "%-24s %s" "worst reset slack (ps)" [format %.1f $reset_slack]]
puts $handle [format "%-24s %s" "cells" $cells]
puts $handle [format "%-24s %s" "flops" $registers]
close $handle
