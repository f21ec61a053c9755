# worst slack of each path group at each corner and the count of unrouted signal nets, one item a line

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]
puts $channel "corners $::env(CORNERS)"
close $channel

foreach corner $::env(CORNERS) {
  set channel [open $report_file a]
  puts $channel "corner $corner setup"
  close $channel
  report_checks -path_delay max -corner $corner -format slack_only -digits 2 >> $report_file
  set channel [open $report_file a]
  puts $channel "corner $corner hold"
  close $channel
  report_checks -path_delay min -corner $corner -format slack_only -digits 2 >> $report_file
}

# a signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set channel [open $report_file a]
puts $channel "routed nets [expr {$signal_nets - $unrouted}] of $signal_nets"
puts $channel "unrouted nets $unrouted"
close $channel

# worst hold paths of each corner, for the known issues
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -corner $corner -group_path_count 5 -fields {slew capacitance fanout} \
    > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
