# One clock for the core and both AXI ports
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT TIMING
# AXI masters and slaves outside the block are assumed to launch and capture on
# registers, so a fifth of the cycle is left to each side of the boundary.
set io_max [expr {$clk_period * 0.2}]
set io_min 10
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset tree is built after placement, so its fan-out is not timed before then.
set_false_path -from [get_ports rst_n]
