# Corner and routing summary
#
# Runs after the flow's final report, with the routed design and its
# extracted parasitics loaded, and writes 6_corners.rpt for syn/flow_report.py.

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]

# Write worst slack per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $report [format "slack %s %s %.4f" $corner $check [expr { $slack * 1e9 }]]
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
puts "corner_report: wrote $report_path"
