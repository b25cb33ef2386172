# setup and hold at both the slow and the fast corner, on the extracted wires of the final report
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "time unit [sta::unit_scaled_suffix time]"
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  if {$scene == "NULL" || $scene == ""} {
    error "corner_figures.tcl: no corner $corner is loaded"
  }
  foreach check {max min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $check] 2]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $check] 2]
    puts $report "$corner $check worst slack $worst"
    puts $report "$corner $check total negative slack $total"
  }
}
close $report

# the worst path from and to the block's own ports at each corner, to read how their delays apply
set ports_report $::env(REPORTS_DIR)/6_block_ports.rpt
close [open $ports_report w]
set block_inputs {}
set block_outputs {}
foreach name $::env(PNR_BLOCK_PORTS) {
  foreach port [get_ports $name] {
    if {[get_property $port direction] == "input"} {
      lappend block_inputs $port
    } else {
      lappend block_outputs $port
    }
  }
}
foreach corner {WC BC} {
  foreach check {max min} {
    if {[llength $block_inputs] > 0} {
      report_checks -from $block_inputs -path_delay $check -scenes $corner -format full_clock_expanded \
        -fields {slew cap} -digits 2 >> $ports_report
    }
    if {[llength $block_outputs] > 0} {
      report_checks -to $block_outputs -path_delay $check -scenes $corner -format full_clock_expanded \
        -fields {slew cap} -digits 2 >> $ports_report
    }
  }
}
