# Hold at the ports needs a chain of buffers on nearly every port bit, because
# the neighbours' clock is late at the fast corner's outputs and early at the
# slow corner's inputs. In a small unit that is more buffers than the
# repair's default cap of a fifth of the cells, so hold is repaired again here
# with a wider cap, and the cells placed again.
#
# The estimates before detailed routing put this unit's own clock tree up to
# about a quarter later at the fast corner than the routed tree has it. That
# hides hold misses on the outputs, which this tree launches and the ideal
# io_clk captures. The outputs are therefore repaired against a hold
# uncertainty of 100 ps from clk to io_clk, which is then taken away again,
# so the constraints' own figure is the one that the later steps and the
# reports use.
set_clock_uncertainty -from [get_clocks clk] -to [get_clocks io_clk] -hold 100
# A pass may add at most as many buffers as the unit has cells, which is not
# enough for the wide feed-throughs of the write arbiter, so the passes go on
# while hold misses its margin and the last pass still helped.
set hold_worst [worst_slack -min]
for {set pass 0} {$pass < 4 && $hold_worst < $::env(HOLD_SLACK_MARGIN)} {incr pass} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
    -warn_on_max_buffer_count -verbose
  set hold_before $hold_worst
  set hold_worst [worst_slack -min]
  puts "hold repair pass [expr {$pass + 1}]: worst hold slack [format %.1f $hold_worst]"
  if {$hold_worst <= $hold_before} {
    break
  }
}
unset_clock_uncertainty -from [get_clocks clk] -to [get_clocks io_clk] -hold
detailed_placement
check_placement -verbose
