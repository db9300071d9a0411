# Per-corner figures and routed nets of a finished layout

# Read the smallest and largest insertion delay of the clock tree
# A report that cannot be read gives none, which syn/pnr_report.py rejects,
# so the flow still writes its results.
proc clock_insertion {scene} {
  # The capture evaluates its body in a scope of its own, so the scene is
  # substituted here.
  sta::with_output_to_variable text [list report_clock_latency -clock clk -scenes $scene]
  if {[regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $text -> low high]} {
    return [list $low $high]
  }
  return {none none}
}

# Write one line per corner, in ps and W, for syn/pnr_report.py
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set power [lindex [sta::design_power $scene] 3]
  lassign [clock_insertion $corner] insertion_min insertion_max
  puts $report [format "%s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f power %.6g insertion %s %s" \
    $corner \
    [sta::time_sta_ui [sta::worst_slack_scene $scene max]] \
    [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene max]] \
    [sta::time_sta_ui [sta::worst_slack_scene $scene min]] \
    [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene min]] \
    $power $insertion_min $insertion_max]
}
close $report

# List the signal nets that have no wire
# The router checks the connections of every net after each pass and stops
# on an open, so a net with a wire is taken as connected.
set nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND} || [$net isConnectedByAbutment]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire eq "NULL" || [$wire length] == 0} {
    lappend unrouted [$net getName]
  }
}

set report [open $::env(REPORTS_DIR)/6_nets.rpt w]
puts $report "nets $nets unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $report "unrouted $name"
}
close $report
