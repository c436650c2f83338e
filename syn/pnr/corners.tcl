# worst slack and total negative slack per corner, in ps, after extraction
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set figures {}
  foreach {name min_max} {setup max hold min} {
    lappend figures ${name}_ws [format %.1f [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]]
    lappend figures ${name}_tns [format %.1f [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]]
  }
  puts $report "corner $corner $figures"
}
close $report
