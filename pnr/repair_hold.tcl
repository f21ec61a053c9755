# hold repair again behind the clock tree, with no cap on buffers
# A unit on a die sized for its pins has thousands of input paths that need delay against the far side's
# tree, more than the resizer's default share of 20 % of the instances covers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
