# =============================================================================
# signoff.tcl : slack per corner and unrouted nets after the final report
# =============================================================================

# Sourced by the flow after its final report, on the routed design with the
# parasitics that the report used. syn/pnr_table.py reads the result.

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check name} {max setup min hold} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $check] 2]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $check] 2]
    puts $signoff [format "%-6s %-3s worst_slack %10s tns %10s" $name $corner $worst $total]
  }
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire was left unrouted
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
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
puts $signoff [format "%-6s nets %d unrouted %d" routing $signal_nets $unrouted]
close $signoff

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set signoff [open $signoff_file a]
    puts $signoff "\npath $check $corner"
    close $signoff
    report_checks -path_delay $check -scenes $corner -format summary >> $signoff_file
  }
}
