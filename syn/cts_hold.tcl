# Hold repair after the clock tree, with a larger buffer budget
#
# The 50 ps clock uncertainty of the constraints counts against hold too, so at
# the fast corner a register fed straight from another register (delay lines,
# pipeline copies) misses hold by up to about 20 ps. kp_channel has about 8,000
# such endpoints, and the flow's own repair stops at its 20 % buffer cap with
# most of them still failing. We let this pass add up to 60 % and then legalize.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
