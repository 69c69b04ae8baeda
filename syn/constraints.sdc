# One clock for the core and both AXI ports
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT TIMING
# The neighbours on both sides are registers on the same balanced clock tree
# as this block, so they launch and capture at the tree's insertion delay:
# about 300 ps at the slow corner and about 130 ps at the fast corner, where
# the buffers take half the time. The virtual clock io_clk carries that
# insertion as source latency, the fast figure early and the slow figure late,
# and it launches the inputs and captures the outputs. Hold at an input is
# then checked against the early launch, and hold at an output against the
# late capture, at both corners. A fifth of the cycle is left to each side of
# the boundary at most, and 10 ps at least.
set io_max [expr {$clk_period * 0.2}]
set io_min 10
set io_tree_early 130
set io_tree_late 300
create_clock -name io_clk -period $clk_period
set_clock_latency -source -early $io_tree_early [get_clocks io_clk]
set_clock_latency -source -late $io_tree_late [get_clocks io_clk]
set_clock_uncertainty -setup 50 [get_clocks io_clk]
set_clock_uncertainty -hold 20 [get_clocks io_clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock io_clk $data_inputs
set_input_delay -min $io_min -clock io_clk $data_inputs
set_output_delay -max $io_max -clock io_clk [all_outputs]
set_output_delay -min $io_min -clock io_clk [all_outputs]

# RESET
# The registered reset of each unit drives every flop of the unit through one
# net, which stays unbuffered until placement. Paths from the reset stages are
# left out of synthesis and placement for that reason, and the layout removes
# this exception before the clock tree (reset_timing.tcl), so that every
# later step times and repairs them at both corners.
set reset_stages [get_cells -hierarchical -quiet *u_rst_pipe*stage_reg*]
if {[llength $reset_stages] > 0} {
  set_false_path -from $reset_stages
}
