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

# RESET PATHS
# The worst path from the unit's reset stage at each corner. A unit with a
# stage but no timed path from it has no reset line and fails the check.
set reset_stages [get_cells -hierarchical -quiet *u_rst_pipe*stage_reg*]
puts $out "reset stages [llength $reset_stages]"
if {[llength $reset_stages] > 0} {
  foreach corner_name $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      set path_ends [find_timing_paths -from $reset_stages -path_delay $min_max -scenes $corner_name \
                       -group_path_count 1 -sort_by_slack]
      if {[llength $path_ends] > 0} {
        set worst [sta::time_sta_ui [[lindex $path_ends 0] slack]]
        puts $out [format "reset %s %s worst %.2f" $corner_name $check $worst]
      }
    }
  }
}

# PORT PATHS
# The worst path from the data inputs and to the outputs at each corner, both
# timed against the virtual clock io_clk. A unit without a timed path on
# either side fails the check.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
foreach corner_name $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    foreach {side selection} [list inputs [list -from $data_inputs] outputs [list -to [all_outputs]]] {
      set path_ends [find_timing_paths {*}$selection -path_delay $min_max -scenes $corner_name \
                       -group_path_count 1 -sort_by_slack]
      if {[llength $path_ends] > 0} {
        set worst [sta::time_sta_ui [[lindex $path_ends 0] slack]]
        puts $out [format "port %s %s %s worst %.2f" $side $corner_name $check $worst]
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
