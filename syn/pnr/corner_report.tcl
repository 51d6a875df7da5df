# =============================================================================
# corner_report.tcl : slack per corner and unrouted nets
# =============================================================================

set report_path $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_path w]
set path_count 10

# -----------------------------------------------------------------------------
# Worst and total slack at each corner, in ps
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# -----------------------------------------------------------------------------
# Worst paths at each corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set ends [find_timing_paths -scenes $corner -path_delay $min_max \
      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
    foreach end [lrange $ends 0 [expr {$path_count - 1}]] {
      set start_pin [get_full_name [get_property $end startpoint]]
      set end_pin [get_full_name [get_property $end endpoint]]
      set slack [expr {[$end slack] * 1e12}]
      puts $report [format "path %s %s %.1f %s %s" $corner $check $slack $start_pin $end_pin]
    }
  }
}

# -----------------------------------------------------------------------------
# Signal nets with two or more pins and no wire
# -----------------------------------------------------------------------------

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

close $report
