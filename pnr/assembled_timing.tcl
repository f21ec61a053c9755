set folder $::env(ASSEMBLY_DIR)
set reports $::env(REPORTS_DIR)
set parasitics $::env(ASSEMBLY_PARASITICS)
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

# libraries and netlist
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach file $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $file
  }
}
read_verilog $folder/assembled.v
if { ![link_design $::env(DESIGN_NAME)] } {
  puts "assembled timing: the netlist does not link"
  exit 1
}
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# unit instances, their parasitics and the wires between them
set leaves {}
foreach line [lines $folder/instances.tsv] {
  lassign [split $line "\t"] path unit spef
  lappend leaves [list [string map {\\ {}} $path] $unit]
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
set leaf_of {}
foreach leaf $leaves {
  dict set leaf_of {*}$leaf
}

set summary [open $reports/summary.txt w]
report_parasitic_annotation > $reports/annotation.txt
set unannotated 0
foreach line [lines $reports/annotation.txt] {
  if { [regexp {Found (\d+) (partially )?unannotated drivers} $line -> count] } {
    incr unannotated $count
  }
}
if { $parasitics && $unannotated } {
  note "parasitics: $unannotated drivers without parasitics, see annotation.txt"
  set failed 1
} elseif { !$parasitics } {
  note "parasitics: none read, every wire ideal"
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

# path ends of the given kind as pairs of slack and path end, the worst first
proc ends {corner delay groups args} {
  set found {}
  foreach group $groups {
    foreach end [find_timing_paths -corner $corner -path_delay $delay -path_group $group \
      -endpoint_path_count 1 {*}$args] {
      lappend found [list [get_property $end slack] $end]
    }
  }
  return [lsort -real -index 0 $found]
}

proc copy_of {unit} {
  global reset_of
  return [expr { [dict exists $reset_of $unit] ? [dict get $reset_of $unit] : "-" }]
}

proc slack_of {end} {
  return [format %.2f [get_property $end slack]]
}

proc end_of {pair} {
  return [lindex $pair 1]
}

set kinds {
  {setup max data}
  {hold min data}
  {recovery max asynchronous}
  {removal min asynchronous}
}

foreach corner $::env(CORNERS) {
  set table [open $reports/$corner.txt w]
  set paths $reports/${corner}_paths.txt
  file delete $paths

  # paths between units, and paths that cross a unit boundary to or from a port of the block
  foreach kind $kinds {
    lassign $kind check delay group
    set groups [expr { $group eq "data" ? $data_groups : [list $group] }]
    set found [ends $corner $delay $groups -through $boundary -group_path_count 200]
    foreach where {units ports} {
      set listed($where) {}
    }
    foreach pair $found {
      set where [expr { [port_path [end_of $pair]] ? "ports" : "units" }]
      if { [llength $listed($where)] < 5 } {
        lappend listed($where) [end_of $pair]
      }
    }
    if { $found ne {} && [lindex $found 0 0] < 0 } {
      set found [ends $corner $delay $groups -through $boundary -slack_max -0.001 -group_path_count 10000000]
    }
    foreach where [expr { $group eq "data" ? {units ports} : {units} }] {
      set title [expr { $where eq "units" ? "between units" : "unit and port" }]
      set violating 0
      foreach pair $found {
        if { [lindex $pair 0] < 0 && [port_path [end_of $pair]] == ($where eq "ports") } {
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

  # every reset copy: all clear and preset checks, and paths from the copies into data pins
  set copies {}
  set reset_of {}
  foreach line [lines $folder/resets.tsv] {
    lassign [split $line "\t"] path net
    dict set reset_of [string map {\\ {}} $path] $net
    if { $net ne "rst_n" } {
      lappend copies "u_own/[string map {[ \\[ ] \\]} $net]"
    }
  }
  set copy_pins [get_pins [lsort -unique $copies]]
  set buckets {}
  foreach kind $kinds {
    lassign $kind check delay group
    if { $group eq "data" } {
      set found [ends $corner $delay $data_groups -through $copy_pins -group_path_count 10000000]
    } else {
      set found [ends $corner $delay [list $group] -group_path_count 10000000]
    }
    set worst ""
    set violating 0
    foreach pair $found {
      lassign $pair slack end
      set unit [unit_of [get_property $end endpoint]]
      set key [list $unit $check]
      if { ![dict exists $buckets $key] } {
        dict set buckets $key [list $slack 0 0]
      }
      lassign [dict get $buckets $key] least count short
      incr count
      if { $slack < 0 } {
        incr short
        incr violating
      }
      dict set buckets $key [list $least $count $short]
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
    set unit [unit_of [get_property $worst endpoint]]
    note [format "%s %-8s on reset copies: worst %9s ps, %6d violating endpoints, %s (%s)" $corner $check \
      [slack_of $worst] $violating $unit [copy_of $unit]]
  }
  puts $table "$corner reset copies: unit, copy, then worst slack, checks and violations of each kind"
  foreach leaf [lsort -index 0 $leaves] {
    set unit [lindex $leaf 0]
    set row [format "  %-40s %-24s" $unit [copy_of $unit]]
    foreach kind $kinds {
      set check [lindex $kind 0]
      if { [dict exists $buckets [list $unit $check]] } {
        lassign [dict get $buckets [list $unit $check]] slack count violating
        append row [format "  %s %9.2f %6d %5d" $check $slack $count $violating]
      } else {
        append row [format "  %s %9s %6d %5d" $check - 0 0]
      }
    }
    puts $table $row
  }
  close $table
}

close $summary
exit $failed
