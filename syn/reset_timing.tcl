# Placement has buffered the reset nets, so their paths are timed from here on
set reset_stages [get_cells -hierarchical -quiet *u_rst_pipe*stage_reg*]
if {[llength $reset_stages] > 0} {
  unset_path_exceptions -from $reset_stages
}
puts "reset paths timed from [llength $reset_stages] reset stages"
