set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set detail_file $::env(REPORTS_DIR)/6_constraints.rpt
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
file delete $detail_file $drc_file

proc note {path text} {
  set channel [open $path a]
  puts $channel $text
  close $channel
}

proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

set channel [open $report_file w]
puts $channel "corners $::env(CORNERS)"
close $channel

# recovery and removal at asynchronous clears, whatever the tool's default
set ::sta_recovery_removal_checks_enabled 1

# clocks
foreach clock [all_clocks] {
  note $report_file [format "clock %s period %.2f propagated %d registers %d" [get_name $clock] \
    [get_property $clock period] [get_property $clock is_propagated] [llength [all_registers -clock $clock]]]
}

# worst slack of each path group
foreach corner $::env(CORNERS) {
  note $report_file "corner $corner setup"
  report_checks -path_delay max -corner $corner -format slack_only -digits 2 >> $report_file
  note $report_file "corner $corner hold"
  report_checks -path_delay min -corner $corner -format slack_only -digits 2 >> $report_file
}

# gaps in the constraints, listed in the detail file
foreach check {no_input_delay no_output_delay no_clock multiple_clock loops generated_clocks} {
  set clean [check_setup -verbose -$check >> $detail_file]
  note $report_file "constraint $check [expr {$clean ? "pass" : "fail"}]"
}

# A hollow unit's outputs that a unit inside it drives have no driver in its own layout, and the check
# lists them as unconstrained. They are counted apart, so that any other endpoint that it lists fails.
proc undriven_output {name} {
  set port [get_ports -quiet $name]
  if {$port eq "" || [get_property $port direction] ne "output"} {
    return 0
  }
  set net [get_nets -quiet -of_objects $port]
  if {$net eq ""} {
    return 1
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "input"} {
      return 0
    }
  }
  foreach other [get_ports -quiet -of_objects $net] {
    if {[get_property $other direction] ne "output"} {
      return 0
    }
  }
  return 1
}

set endpoint_file $::env(REPORTS_DIR)/6_unconstrained.rpt
set clean [check_setup -verbose -unconstrained_endpoints > $endpoint_file]
note $report_file "constraint unconstrained_endpoints [expr {$clean ? "pass" : "fail"}]"
set listed 0
set undriven 0
set channel [open $endpoint_file]
while {[gets $channel line] >= 0} {
  if {[regexp {^\s+(\S+)$} $line -> name]} {
    incr listed
    incr undriven [undriven_output $name]
  }
}
close $channel
note $report_file "unconstrained endpoints $listed, undriven output ports $undriven"

# A port or register pin with a setup check and no hold check, or the reverse, is timed one way only,
# as a port with a maximum delay and no minimum leaves the pins behind it.
proc timed_ways {objects kind detail_file} {
  set one 0
  set both 0
  foreach object $objects {
    set late [finite [get_property $object slack_max]]
    set early [finite [get_property $object slack_min]]
    if {$late && $early} {
      incr both
    } elseif {$late || $early} {
      incr one
      note $detail_file "$kind timed one way: [get_full_name $object]"
    }
  }
  return [list $one $both [llength $objects]]
}

set register_pins [concat [all_registers -data_pins] [all_registers -async_pins]]
lassign [timed_ways [concat [all_inputs] [all_outputs]] port $detail_file] one both total
note $report_file "ports timed one way $one and both ways $both of $total"
lassign [timed_ways $register_pins pin $detail_file] one both total
note $report_file "register pins timed one way $one and both ways $both of $total"

# A clear pin that a signal reaches and no recovery or removal check covers is unconstrained too, and
# check_setup passes by pins whose only checks are these.
set untimed 0
foreach pin $register_pins {
  if {[finite [get_property $pin slack_max]] || [finite [get_property $pin slack_min]]} {
    continue
  }
  foreach property {arrival_max_rise arrival_max_fall arrival_min_rise arrival_min_fall} {
    if {[finite [get_property $pin $property]]} {
      incr untimed
      note $detail_file "pin reached and untimed: [get_full_name $pin]"
      break
    }
  }
}
note $report_file "register pins reached and untimed $untimed"

# drivers with loads and without parasitics, whose wires would time as ideal
set annotation_file $::env(REPORTS_DIR)/6_annotation.rpt
report_parasitic_annotation -report_unannotated > $annotation_file
set unannotated 0
set channel [open $annotation_file]
while {[gets $channel line] >= 0} {
  if {![regexp {^\s+(\S+)$} $line -> name]} {
    continue
  }
  set pin [get_pins -quiet $name]
  if {$pin eq ""} {
    set pin [get_ports -quiet $name]
  }
  set net [get_nets -quiet -of_objects $pin]
  if {$pin eq "" || ($net ne "" && [llength [get_pins -quiet -of_objects $net]]
      + [llength [get_ports -quiet -of_objects $net]] > 1)} {
    incr unannotated
    note $detail_file "driver without parasitics: $name"
  }
}
close $channel
note $report_file "loaded drivers without parasitics $unannotated"

# unrouted nets of two or more pins, of any use but supply
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    note $detail_file "unrouted net: [$net getName]"
  }
}
note $report_file "routed nets [expr {$signal_nets - $unrouted}] of $signal_nets"
note $report_file "unrouted nets $unrouted"

# the router's rule check of the final layout, after every call of the router and the fill
drt::check_drc -output_file $drc_file

# worst hold paths of each corner, for the known issues
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -corner $corner -group_path_count 5 -fields {slew capacitance fanout} \
    > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
