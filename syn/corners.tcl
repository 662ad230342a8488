# The stock final report gives only the worst slack over both corners, so the
# slack and the violating endpoints of each corner are written here.

if { [[ord::get_db] getChip] == "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
file delete $::env(REPORTS_DIR)/6_violations.rpt
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$min_max]
    set violations 0
    foreach path [find_timing_paths -corner $corner -path_delay $min_max -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1] {
      if { [$path slack] < 0 } {
        incr violations
      }
    }
    puts $report [format "%s %s worst_slack %.1f violations %d" $corner $check $slack \
      $violations]
    report_checks -corner $corner -path_delay $min_max -slack_max 0 -group_path_count 100 \
      -endpoint_path_count 1 -format end >> $::env(REPORTS_DIR)/6_violations.rpt
  }
}
close $report
