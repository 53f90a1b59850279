# Timing at each corner after the clock tree and its timing repair, run by the flow's CTS step

# The stock repair stops adding hold buffers at a fifth of the instance count. Both builds reach
# that limit before every register that holds its value through its own enable select meets the
# hold margin, so hold is repaired once more with a higher limit and the new cells are placed
# legally. With the decoder port's FIFO the 1 x 4 build needs more than 40% in this pass, and the
# repair stops the flow when it reaches its limit.
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 60 -verbose
detailed_placement
report_design_area_metrics

# Constraints' own hold uncertainty for the reports and the SDC of the step
clear_hold_margins

set corner_stage 4
source [file join [file dirname [info script]] corners.tcl]
