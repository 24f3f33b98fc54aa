# ============================================================================
# report_signoff.tcl : corner slacks and open nets of the final layout
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ============================================================================
# Slack per corner
# ============================================================================
foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack %-3s %12.2f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack  %-3s %12.2f" $corner [worst_slack -min -corner $corner]]
}

# ============================================================================
# Signal nets without wires
# ============================================================================
# A net with fewer than two pins needs no wire, so it is not counted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "signal_nets %12d" $signal_nets]
puts $report [format "unrouted_nets %10d" $unrouted]

close $report
