# Sign-off figures after extraction, one per line: whether every net is routed, then the worst
# setup and hold slack in ns of each corner.
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $report "routed [design_is_routed]"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $report "$corner setup [sta::format_time [sta::worst_slack_scene $scene max] 3]"
  puts $report "$corner hold [sta::format_time [sta::worst_slack_scene $scene min] 3]"
}
close $report
