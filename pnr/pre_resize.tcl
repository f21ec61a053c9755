# the synchronized reset fans out to every register with a reset; a fan-out limit makes the resizer
# build a buffer tree for it, where slew repair alone leaves a chain that misses recovery by 240 ps
set_max_fanout 24 [current_design]
