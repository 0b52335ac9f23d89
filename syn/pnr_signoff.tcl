# Routing state and worst slack per corner of the finished layout, for make pnr
set report [open $::env(REPORTS_DIR)/6_bae_signoff.rpt w]
puts $report "routed [expr {[design_is_routed] ? "yes" : "no"}]"

# Recovery and removal on the resets are timed here, now that they are buffered
set sta_recovery_removal_checks_enabled 1
foreach corner {slow fast} {
  set scene [sta::find_scene $corner]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 3]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 3]
  puts $report "$corner setup $setup hold $hold"
}
close $report
