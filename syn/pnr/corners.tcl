# Per-corner timing and power of a finished layout

# Write one line per corner, in ps and W, for syn/pnr_report.py
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set power [lindex [sta::design_power $scene] 3]
  puts $report [format "%s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f power %.6g" \
    $corner \
    [sta::time_sta_ui [sta::worst_slack_scene $scene max]] \
    [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene max]] \
    [sta::time_sta_ui [sta::worst_slack_scene $scene min]] \
    [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene min]] \
    $power]
}
close $report
