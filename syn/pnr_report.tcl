# Sourced by the flow after its final report (POST_FINAL_REPORT_TCL). The flow reports
# the worst slack over all corners together, so the slacks of every corner of CORNERS are
# written here to $REPORTS_DIR/6_corners.rpt, with the routing state and the size of the
# run for the layout table.
set report $::env(REPORTS_DIR)/6_corners.rpt
set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"

# SIZE
set defs [open $::env(REPO_ROOT)/rtl/include/hfh_defs.vh r]
set text [read $defs]
close $defs
foreach name {HFH_CHANNELS HFH_PROFILES} {
  if { ![regexp "localparam\\s+$name\\s*=\\s*(\\d+)" $text match value] } {
    error "syn/pnr_report.tcl: no $name in rtl/include/hfh_defs.vh"
  }
  puts $out "size $name $value"
}
puts $out "parameters [expr { $::env(UNIT_TOP_PARAMS) eq {} ? {none} : $::env(UNIT_TOP_PARAMS) }]"

# ROUTING
puts $out "routed [design_is_routed]"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $out [format "slack %s %s ws %.1f tns %.1f" $corner $check $slack $tns]
  }
}
close $out

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format end -group_path_count 5 >> $report
  report_checks -path_delay min -corner $corner -format end -group_path_count 5 >> $report
}
