foreach name {BUDGET_NETLIST BUDGET_TOP BUDGET_SDC BUDGET_DIR BUDGET_UNITS BUDGET_LEFS BUDGET_LIBS BUDGET_FEED
  BUDGET_FEED_HOLLOW BUDGET_GUARD} {
  if {![info exists ::env($name)]} {
    error "port_budgets: $name is not set"
  }
}
set feed $::env(BUDGET_FEED)
set feed_hollow $::env(BUDGET_FEED_HOLLOW)
set guard $::env(BUDGET_GUARD)

foreach lef $::env(BUDGET_LEFS) {
  read_lef $lef
}
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design -hier $::env(BUDGET_TOP)
read_sdc $::env(BUDGET_SDC)

# registers and ports on one reference, the clock at the registers
set_clock_latency -source 0 [get_clocks clk_ports]
set period [get_property [get_clocks clk] period]

# kept instances
proc pattern {path} {
  return [expr {$path eq "" ? "*" : "[string map {{[} {\[} {]} {\]}} $path]/*"}]
}

proc kept_children {path} {
  set found {}
  foreach inst [get_cells -quiet [pattern $path]] {
    if {[get_property $inst is_hierarchical]} {
      lappend found [get_full_name $inst]
    }
  }
  return $found
}

set top_kept [kept_children ""]
set all_kept $top_kept
foreach inst $top_kept {
  lappend all_kept {*}[kept_children $inst]
}

# a kept instance with kept instances inside is laid out hollow, as the top is
set hollow_paths [list ""]
foreach inst $all_kept {
  if {[llength [kept_children $inst]] > 0} {
    lappend hollow_paths $inst
  }
}

# the layout that owns a leaf pin: the deepest kept instance above it
proc owner {pin} {
  set name [get_full_name [$pin instance]]
  set best ""
  foreach inst $::all_kept {
    if {[string first "$inst/" $name] == 0 && [string length $inst] > [string length $best]} {
      set best $inst
    }
  }
  return $best
}

proc plain {name} {
  return [string map {\\ {}} $name]
}

# nets at the boundaries, before any buffer splits them
set boundary_pins {}
foreach inst $all_kept {
  foreach pin [get_pins -quiet [pattern $inst]] {
    lappend boundary_pins $pin
  }
}
set net_count 0
foreach pin $boundary_pins {
  set net [$pin net]
  if {$net eq "NULL"} {
    continue
  }
  set key [get_full_name $net]
  set pin_level_net([get_full_name $pin]) $key
  if {[info exists net_driver($key)]} {
    set pin_net([get_full_name $pin]) $net_driver($key)
    continue
  }
  set driver ""
  set loads {}
  set to_output 0
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_top_level_port]} {
      if {[get_property $other direction] eq "input"} {
        set driver $other
      } else {
        set to_output 1
      }
    } elseif {[$other is_leaf]} {
      if {[$other is_driver]} {
        set driver $other
      } else {
        lappend loads $other
      }
    }
  }
  $iterator finish
  if {$driver eq ""} {
    set net_driver($key) ""
  } else {
    set name [get_full_name $driver]
    set from_port [$driver is_top_level_port]
    set driver_owner [expr {$from_port ? "port" : [owner $driver]}]
    set net_driver($key) $name
    set driver_owner_of($name) $driver_owner
    set driver_info($name) [list $from_port $to_output]
    foreach load $loads {
      if {[owner $load] ne $driver_owner} {
        lappend driver_loads($name) $load
      }
    }
  }
  set pin_net([get_full_name $pin]) $net_driver($key)
  incr net_count
}
puts "port_budgets: [llength $boundary_pins] boundary pins on $net_count nets"

# paths that pass through a layout, from the net it receives to the net it drives
set pairs {}
foreach name [array names driver_loads] {
  foreach load $driver_loads($name) {
    set layout [owner $load]
    foreach reached [get_fanout -from $load] {
      set reached_name [get_full_name $reached]
      if {$reached_name ne $name && [info exists driver_owner_of($reached_name)]
          && $driver_owner_of($reached_name) eq $layout} {
        dict set pairs "$name $reached_name" $layout
      }
    }
  }
}
puts "port_budgets: [dict size $pairs] pairs of nets with a path through a layout"

# wide nets buffered as the layout will, since a net of thousands of pins would count its load unbuffered
repair_design -pre_placement

# Every net across a unit boundary gets one boundary time t, first its latest arrival plus half its
# slack. A path that passes through a layout then moves the time of the net it enters by earlier and
# that of the net it leaves by later until the layout has its delay in synthesis plus the feed-through
# allowance (more for the lane's own logic, whose die is sized for its pins), since it would otherwise
# get no more than that delay. The driving unit gets output_max
# period - t and every receiving unit input_max t, so each boundary sums to the period. A net between
# a unit and the block's ports keeps the block's own port delays.
set input_max 350
set output_max 350
set no_path [expr {int(ceil($period / 2.0))}]
foreach name [array names driver_info] {
  lassign $driver_info($name) from_port to_output
  set driver [get_pins -quiet $name]
  if {$driver eq ""} {
    set driver [get_ports $name]
  }
  set arrival($name) [expr {max([get_property $driver arrival_max_rise], [get_property $driver arrival_max_fall])}]
  set slack($name) [get_property $driver slack_max]
  set fixed($name) 1
  if {$from_port} {
    set time($name) $input_max
  } elseif {![string is double -strict $slack($name)] || abs($slack($name)) > 1e9 || abs($arrival($name)) > 1e9} {
    set time($name) $no_path
  } else {
    set time($name) [expr {$arrival($name) + $slack($name) / 2.0}]
    set fixed($name) $to_output
  }
}

# Margins of the two nets of a pair are relaxed toward the allowance, half from each side, but neither
# side is left less than the guard beyond its own delay in synthesis.
for {set round 0} {$round < 8} {incr round} {
  dict for {pair layout} $pairs {
    lassign $pair entry leave
    if {$time($entry) == $no_path || $time($leave) == $no_path || ($fixed($entry) && $fixed($leave))} {
      continue
    }
    set allowance [expr {$layout ne "" && [lsearch -exact $hollow_paths $layout] >= 0 ? $feed_hollow : $feed}]
    set short [expr {$arrival($leave) - $arrival($entry) + $allowance - ($time($leave) - $time($entry))}]
    if {$short <= 0} {
      continue
    }
    set earliest [expr {min($time($entry), $arrival($entry) + $guard)}]
    set latest [expr {max($time($leave), $arrival($leave) + $slack($leave) - $guard)}]
    set room_entry [expr {$fixed($entry) ? 0.0 : $time($entry) - $earliest}]
    set room_leave [expr {$fixed($leave) ? 0.0 : $latest - $time($leave)}]
    set move_entry [expr {min($room_entry, max($short / 2.0, $short - $room_leave))}]
    set move_leave [expr {min($room_leave, $short - $move_entry)}]
    set time($entry) [expr {$time($entry) - $move_entry}]
    set time($leave) [expr {$time($leave) + $move_leave}]
  }
}

set log [open $::env(BUDGET_DIR)/nets.tsv w]
puts $log "driver\tarrival\tslack\ttime"
foreach name [array names driver_info] {
  lassign $driver_info($name) from_port to_output
  if {!$from_port && $to_output} {
    set time($name) [expr {min($time($name), $period - $output_max)}]
  }
  set boundary($name) [expr {round($time($name))}]
  puts $log "$name\t$arrival($name)\t$slack($name)\t$boundary($name)"
}
close $log

# a register clock pin of every layout, from which its ports count at each corner
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {[regexp {[*?\\]} $name] || ![string match DFF* [get_property [$pin instance] ref_name]]} {
    continue
  }
  set layout [owner $pin]
  if {![info exists reference($layout)]} {
    set reference($layout) [expr {$layout eq "" ? $name : [string range $name [string length $layout/] end]}]
  }
}

# one file a unit: its ports by name, or by the names of the nets at a hollow unit's ports
proc write_budgets {unit path entries} {
  set channel [open $::env(BUDGET_DIR)/$unit.sdc w]
  if {![info exists ::reference($path)]} {
    error "port_budgets: no register in $unit to count its ports from"
  }
  puts $channel [list set port_reference $::reference($path)]
  foreach {name time} $entries {
    puts $channel [list set port_budget($name) $time]
  }
  close $channel
  puts "port_budgets: $unit, [expr {[llength $entries] / 2}] ports"
}

proc pin_time {pin_name} {
  set driver $::pin_net($pin_name)
  if {$driver eq ""} {
    return $::no_path
  }
  return $::boundary($driver)
}

foreach {unit path hollow} $::env(BUDGET_UNITS) {
  set entries {}
  if {!$hollow} {
    foreach pin [get_pins [pattern $path]] {
      set full [get_full_name $pin]
      if {[info exists pin_net($full)]} {
        lappend entries [plain [get_name $pin]] [pin_time $full]
      }
    }
  } else {
    if {$path eq ""} {
      foreach port [get_ports *] {
        set name [plain [get_name $port]]
        if {[get_property $port direction] eq "input"} {
          lappend entries $name $input_max
        } else {
          lappend entries $name [expr {$period - $output_max}]
        }
      }
    } else {
      foreach pin [get_pins [pattern $path]] {
        set full [get_full_name $pin]
        if {[info exists pin_net($full)]} {
          lappend entries [plain [get_name $pin]] [pin_time $full]
        }
      }
    }
    # pins of the kept instances inside, named by the net they meet at this level
    set prefix [expr {$path eq "" ? "" : "$path/"}]
    foreach inst [expr {$path eq "" ? $top_kept : [kept_children $path]}] {
      foreach pin [get_pins [pattern $inst]] {
        set full [get_full_name $pin]
        if {![info exists pin_net($full)]} {
          continue
        }
        set net [plain [string range $pin_level_net($full) [string length $prefix] end]]
        lappend entries $net [pin_time $full] from_$net [pin_time $full]
      }
    }
  }
  write_budgets $unit $path $entries
}
