# route again while violations are left, up to three more times
# A later call keeps the sound wires of the one before and routes the rest anew, which cleared what the
# first call left at the pins of the command buffer's register files.
proc route_violations {report} {
  set count 0
  set channel [open $report]
  while {[gets $channel line] >= 0} {
    if {[string match "violation type:*" [string trim $line]]} {
      incr count
    }
  }
  close $channel
  return $count
}

set report $::env(REPORTS_DIR)/5_route_drc.rpt
for {set pass 0} {$pass < 3 && [route_violations $report] > 0} {incr pass} {
  detailed_route -output_drc $report -droute_end_iter 64 -verbose 1
}
