# HOLD REPAIR WITH MORE BUFFERS
# The flow's repair after the clock tree stops at buffers for a fifth of the
# cells. A block whose registers are mostly shift lines needs two or three
# buffers a bit, so hold is repaired here once more with room for one buffer
# a cell, and the cells are legalized again.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
