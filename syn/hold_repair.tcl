# Hold at the ports needs a chain of buffers on nearly every port bit, because
# the neighbours' clock is late at the fast corner's outputs and early at the
# slow corner's inputs. In a small unit that is more buffers than the
# repair's default cap of a fifth of the cells, so hold is repaired again here
# with the cap lifted, and the cells placed again.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
