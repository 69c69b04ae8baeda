# Design rule check of the final database, for the report check
read_db [file join $::env(RESULTS_DIR) 6_final.odb]
set block [ord::get_db_block]

# The M5 keep-outs of the macro pin hook stay in the database but are not part
# of the GDS. They are deleted, so that only drawn shapes are checked.
set obstructions [$block getObstructions]
foreach obstruction $obstructions {
  odb::dbObstruction_destroy $obstruction
}

# RULES, OPENS, ANTENNAS
drt::check_drc -output_file [file join $::env(REPORTS_DIR) 6_final_drc.rpt] -marker_name FINAL
set violations 0
set category [$block findMarkerCategory FINAL]
if { $category != "NULL" } {
  set violations [$category getMarkerCount]
}
set wiring [check_wiring]
set antennas [check_antennas -report_file [file join $::env(REPORTS_DIR) 6_final_antennas.rpt]]

set out [open [file join $::env(REPORTS_DIR) 6_final_drc.txt] w]
puts $out "obstructions deleted [llength $obstructions]"
puts $out "final drc violations $violations"
puts $out "final wiring faults $wiring"
puts $out "final antenna violations $antennas"
close $out
