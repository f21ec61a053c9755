set folder $::env(ASSEMBLY_DIR)
set reports $::env(REPORTS_DIR)
set parasitics $::env(ASSEMBLY_PARASITICS)
set corner $::env(CORNER)
file mkdir $reports
set failed 0

proc lines {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return [lsearch -all -inline -not -exact [split $text "\n"] {}]
}

proc note {text} {
  global summary
  puts $text
  puts $summary $text
}

# one corner a run, which keeps the peak memory down
define_corners $corner
foreach file $::env(${corner}_LIB_FILES) {
  read_liberty $file
}
read_verilog $folder/assembled.v
if { ![link_design $::env(DESIGN_NAME)] } {
  puts "assembled timing: the netlist does not link"
  exit 1
}
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 1

# no tree joins the units, so every unit's clk pin takes the edge of the clock port and the units' own
# insertion delays differ in full. The ideal model puts the edge at every register, as the port budgets assume
set clock_model $::env(ASSEMBLY_CLOCK)
if { $clock_model eq "propagated" } {
  set_propagated_clock [all_clocks]
} elseif { $clock_model ne "ideal" } {
  puts "assembled timing: no clock model $clock_model"
  exit 1
}

# unit instances, their parasitics and the wires between them
set leaf_of {}
foreach line [lines $folder/instances.tsv] {
  lassign [split $line "\t"] path unit spef
  dict set leaf_of [string map {\\ {}} $path] $unit
  if { $parasitics && $spef ne "" } {
    read_spef -path $path $spef
  }
}
if { $parasitics } {
  foreach line [lines $folder/wires.tsv] {
    lassign [split $line "\t"] path unit spef
    if { $path eq "" } {
      read_spef $spef
    } else {
      read_spef -path $path $spef
    }
  }
}

set summary [open $reports/summary_$corner.txt w]
note "$corner clock: $clock_model"

# a driver whose net has no load gets no parasitics, which times nothing
report_parasitic_annotation -report_unannotated > $reports/annotation_$corner.txt
set unannotated 0
set unloaded 0
foreach line [lines $reports/annotation_$corner.txt] {
  if { $parasitics && [regexp {^\s+(\S+)$} $line -> name] } {
    set pin [get_pins -quiet $name]
    if { $pin ne "" && [llength [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin]]] < 2 } {
      incr unloaded
    } else {
      incr unannotated
    }
  }
}
if { $parasitics && $unannotated } {
  note "$corner parasitics: $unannotated drivers with loads and without parasitics, see annotation_$corner.txt"
  set failed 1
} elseif { $parasitics } {
  note "$corner parasitics: every driver with a load annotated, $unloaded drivers without a load"
} else {
  note "$corner parasitics: none read, every wire ideal"
}

set boundary [get_pins [lines $folder/boundary.txt]]
set data_groups {}
foreach clock [all_clocks] {
  lappend data_groups [get_name $clock]
}

proc unit_of {pin} {
  global leaf_of
  set parts [split [get_full_name $pin] /]
  foreach depth {1 2} {
    set path [join [lrange $parts 0 [expr { $depth - 1 }]] /]
    if { [dict exists $leaf_of $path] } {
      return $path
    }
  }
  return "port"
}

proc port_path {end} {
  return [expr { [unit_of [get_property $end startpoint]] eq "port" || [unit_of [get_property $end endpoint]] eq "port" }]
}

# the register or port that starts a path
proc start_of {end} {
  set name [get_full_name [get_property $end startpoint]]
  return [expr { [unit_of [get_property $end startpoint]] eq "port" ? $name : [file dirname $name] }]
}

# path ends of the given kind as pairs of slack and path end, the worst first
proc ends {delay groups args} {
  set found {}
  foreach group $groups {
    foreach end [find_timing_paths -path_delay $delay -path_group $group -endpoint_path_count 1 {*}$args] {
      lappend found [list [get_property $end slack] $end]
    }
  }
  return [lsort -real -index 0 $found]
}

proc slack_of {end} {
  return [format %.2f [get_property $end slack]]
}

set kinds {
  {setup max data}
  {hold min data}
  {recovery max asynchronous}
  {removal min asynchronous}
}

set table [open $reports/$corner.txt w]
set paths $reports/${corner}_paths.txt
file delete $paths

# paths between units, and paths that cross a unit boundary to or from a port of the block
foreach kind $kinds {
  lassign $kind check delay group
  set groups [expr { $group eq "data" ? $data_groups : [list $group] }]
  set found [ends $delay $groups -through $boundary -group_path_count 5000]
  foreach where {units ports} {
    set listed($where) {}
  }
  foreach pair $found {
    set where [expr { [port_path [lindex $pair 1]] ? "ports" : "units" }]
    if { [llength $listed($where)] < 5 } {
      lappend listed($where) [lindex $pair 1]
    }
  }
  if { $found ne {} && [lindex $found 0 0] < 0 } {
    set found [ends $delay $groups -through $boundary -slack_max -0.001 -group_path_count 10000000]
  }
  foreach where [expr { $group eq "data" ? {units ports} : {units} }] {
    set title [expr { $where eq "units" ? "between units" : "unit and port" }]
    set violating 0
    foreach pair $found {
      if { [lindex $pair 0] < 0 && [port_path [lindex $pair 1]] == ($where eq "ports") } {
        incr violating
      }
    }
    puts $table "$corner $check $title, five worst"
    foreach end $listed($where) {
      set start [get_property $end startpoint]
      set stop [get_property $end endpoint]
      puts $table [format "  %10s  %s (%s) -> %s (%s)" [slack_of $end] \
        [get_full_name $start] [unit_of $start] [get_full_name $stop] [unit_of $stop]]
    }
    puts $table "  $violating violating endpoints"
    if { $listed($where) eq {} } {
      note "$corner $check $title: no path"
      if { $where eq "units" } {
        set failed 1
      }
      continue
    }
    set first [lindex $listed($where) 0]
    if { [get_property $first slack] < 0 } {
      set failed 1
    }
    sta::redirect_file_append_begin $paths
    sta::report_path_end $first
    sta::redirect_file_end
    note [format "%s %-8s %-14s worst %9s ps, %6d violating endpoints, %s -> %s" $corner $check "$title:" \
      [slack_of $first] $violating [unit_of [get_property $first startpoint]] \
      [unit_of [get_property $first endpoint]]]
  }
}

# every reset copy and each unit that it clears: all clear and preset checks, and paths from the copies
# into data pins
set copies {}
foreach line [lines $folder/resets.tsv] {
  lassign [split $line "\t"] path net
  if { $net ne "rst_n" } {
    lappend copies "u_own/[string map {[ \\[ ] \\]} $net]"
  }
}
set copy_pins [get_pins [lsort -unique $copies]]
set rows {}
foreach kind $kinds {
  lassign $kind check delay group
  if { $group eq "data" } {
    set found [ends $delay $data_groups -through $copy_pins -group_path_count 10000000]
  } else {
    set found [ends $delay [list $group] -group_path_count 10000000]
  }
  set worst ""
  set violating 0
  foreach pair $found {
    lassign $pair slack end
    set start [start_of $end]
    set key [list $start [unit_of [get_property $end endpoint]]]
    if { ![dict exists $rows $key $check] } {
      dict set rows $key $check [list $slack 0 0]
    }
    lassign [dict get $rows $key $check] least count short
    incr count
    if { $slack < 0 } {
      incr short
    }
    dict set rows $key $check [list $least $count $short]

    # the synchronizer's own clear comes from the port, which is no copy
    if { [unit_of [get_property $end startpoint]] eq "port" } {
      continue
    }
    if { $slack < 0 } {
      incr violating
    }
    if { $worst eq "" } {
      set worst $end
    }
  }
  if { $worst eq "" } {
    if { $group ne "data" } {
      note "$corner $check on reset copies: no check"
      set failed 1
    } else {
      note "$corner $check on reset copies: no path from a copy into a data pin"
    }
    continue
  }
  if { $violating } {
    set failed 1
  }
  note [format "%s %-8s on reset copies: worst %9s ps, %6d violating endpoints, %s -> %s" $corner $check \
    [slack_of $worst] $violating [start_of $worst] [unit_of [get_property $worst endpoint]]]
}
puts $table "$corner reset copies: start, unit, then the worst slack, the count of checks and of violations of each kind"
foreach key [lsort -dictionary [dict keys $rows]] {
  set row [format "  %-44s %-40s" {*}$key]
  foreach kind $kinds {
    set check [lindex $kind 0]
    if { [dict exists $rows $key $check] } {
      lassign [dict get $rows $key $check] slack count short
      append row [format "  %s %9.2f %6d %5d" $check $slack $count $short]
    } else {
      append row [format "  %s %9s %6d %5d" $check - 0 0]
    }
  }
  puts $table $row
}
close $table

close $summary
exit $failed
