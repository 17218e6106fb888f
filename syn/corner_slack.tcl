# WORST SLACK PER CORNER
# The flow's own timing reports give the worst slack over both corners only, so
# every corner is written here for syn/check_layout.py.
set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "%s setup %.2f" $corner [sta::worst_slack -max -scene $corner]]
  puts $report [format "%s hold %.2f" $corner [sta::worst_slack -min -scene $corner]]
}

# ROUTING
puts $report "routed [expr {[design_is_routed] ? 1 : 0}]"
close $report
