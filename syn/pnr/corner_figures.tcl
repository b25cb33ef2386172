# setup at the slow corner and hold at the fast one, on the extracted wires of the final report
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "time unit [sta::unit_scaled_suffix time]"
foreach {corner check} {WC max BC min} {
  set scene [sta::find_scene $corner]
  set worst [sta::format_time [sta::worst_slack_scene $scene $check] 2]
  set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $check] 2]
  puts $report "$corner $check worst slack $worst"
  puts $report "$corner $check total negative slack $total"
}
close $report
