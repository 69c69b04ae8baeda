# Slack at each corner and the routing state, for the report check
set report_file [file join $::env(REPORTS_DIR) corners.rpt]
set out [open $report_file w]

# TIMING
foreach corner_name $::env(CORNERS) {
  set scene [sta::find_scene $corner_name]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $out [format "slack %s %s worst %.2f total %.2f" $corner_name $check $worst $total]
  }
}

# RESET
# The reset port is timed like every other input. A unit without one says so.
if { [llength [get_ports -quiet rst_n]] == 0 } {
  puts $out "reset port none"
} else {
  foreach corner_name $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      set ends [find_timing_paths -from [get_ports rst_n] -path_delay $min_max -scenes $corner_name \
                  -group_path_count 1 -sort_by_slack]
      if { [llength $ends] == 0 } {
        puts $out "reset $corner_name $check untimed"
      } else {
        set worst [get_property [lindex $ends 0] slack]
        puts $out [format "reset %s %s worst %.2f" $corner_name $check $worst]
      }
    }
  }
}

# ROUTING
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "nets signal $signal_nets unrouted $unrouted"
puts $out "routed [design_is_routed]"

close $out
