# =============================================================================
# corner_report.tcl : slack, design rules and clock tree per corner
# =============================================================================

set reports_dir $::env(REPORTS_DIR)
set report [open $reports_dir/6_corners.rpt w]
set path_count 10

# Listings below are in the library units
puts $report [format "units time %s capacitance %s" \
  [sta::unit_scale_abbrev_suffix time] [sta::unit_scale_abbrev_suffix capacitance]]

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
# Max slew, capacitance and fanout violators
# -----------------------------------------------------------------------------

# One listing per corner, clock pins included. The totals count a pin once, or
# once for each corner, so they lie between the longest listing and the sum.
foreach corner $::env(CORNERS) {
  report_check_types -scenes $corner -max_slew -max_capacitance -max_fanout \
    -violators -no_line_splits > $reports_dir/6_drv_$corner.rpt
}
puts $report "drv_total max_slew [sta::max_slew_violation_count]"
puts $report "drv_total max_capacitance [sta::max_capacitance_violation_count]"
puts $report "drv_total max_fanout [sta::max_fanout_violation_count]"

# -----------------------------------------------------------------------------
# Worst slew of every clock net
# -----------------------------------------------------------------------------

set clock_nets [lsort [lmap net [sta::find_all_clk_nets] {$net getName}]]
puts $report "clock_nets [llength $clock_nets]"

# A net that the timing graph does not know keeps its heading and no row, which
# fails the report. Without -net the check would cover the whole design.
foreach corner $::env(CORNERS) {
  set slew_path $reports_dir/6_clock_slew_$corner.rpt
  close [open $slew_path w]
  foreach name $clock_nets {
    set file [open $slew_path a]
    puts $file "net $name"
    close $file
    set net [get_nets -quiet $name]
    if {[llength $net] == 1} {
      report_check_types -scenes $corner -max_slew -net $net -max_count 1 \
        -no_line_splits >> $slew_path
    }
  }
}

# -----------------------------------------------------------------------------
# Clock insertion delay at each corner
# -----------------------------------------------------------------------------

# Each corner has a mode of its own, whose clocks are found only in that mode
set flow_mode [sta::cmd_mode_name]
foreach corner $::env(CORNERS) {
  set_mode $corner
  sta::redirect_file_begin $reports_dir/6_clock_latency_$corner.rpt
  try {
    foreach clock [all_clocks] {
      if {![get_property $clock is_virtual]} {
        report_clock_latency -scenes $corner -clocks $clock
      }
    }
  } finally {
    sta::redirect_file_end
  }
}
set_mode $flow_mode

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
