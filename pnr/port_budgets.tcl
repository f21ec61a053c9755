foreach name {BUDGET_NETLIST BUDGET_TOP BUDGET_SDC BUDGET_DIR BUDGET_UNITS BUDGET_LEFS BUDGET_LIBS BUDGET_FEED} {
  if {![info exists ::env($name)]} {
    error "port_budgets: $name is not set"
  }
}
set feed $::env(BUDGET_FEED)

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
  set load_owners {}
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
        lappend load_owners [owner $other]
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
    set to_hollow 0
    foreach load_owner [lsort -unique $load_owners] {
      if {$load_owner ne $driver_owner && [lsearch -exact $hollow_paths $load_owner] >= 0} {
        set to_hollow 1
      }
    }
    set net_driver($key) $name
    set driver_info($name) [list $from_port $to_hollow $to_output \
      [expr {!$from_port && [lsearch -exact $hollow_paths $driver_owner] >= 0}]]
  }
  set pin_net([get_full_name $pin]) $net_driver($key)
  incr net_count
}
puts "port_budgets: [llength $boundary_pins] boundary pins on $net_count nets"

# wide nets buffered as the layout will, since a net of thousands of pins would count its load unbuffered
repair_design -pre_placement

# Every net across a unit boundary gets one boundary time: the latest arrival plus half the slack, moved
# by half the feed-through allowance (at most a quarter of the slack) toward a hollow layout on either
# side, whose own logic would otherwise get no more than its delay in synthesis. The driving unit gets
# output_max period - t and every receiving unit input_max t, so each boundary sums to the period. A net
# between a unit and the block's ports keeps the block's own port delays.
set input_max 350
set output_max 350
set no_path [expr {int(ceil($period / 2.0))}]
set log [open $::env(BUDGET_DIR)/nets.tsv w]
puts $log "driver\tarrival\tslack\tfrom_hollow\tto_hollow\ttime"
foreach name [array names driver_info] {
  lassign $driver_info($name) from_port to_hollow to_output from_hollow
  set driver [get_pins -quiet $name]
  if {$driver eq ""} {
    set driver [get_ports $name]
  }
  set arrival [expr {max([get_property $driver arrival_max_rise], [get_property $driver arrival_max_fall])}]
  set slack [get_property $driver slack_max]
  if {$from_port} {
    set time $input_max
  } elseif {![string is double -strict $slack] || abs($slack) > 1e9 || abs($arrival) > 1e9} {
    set time $no_path
    set arrival -
    set slack -
  } else {
    set shift [expr {max(0.0, min($feed / 2.0, $slack / 4.0))}]
    set time [expr {$arrival + $slack / 2.0 + ($from_hollow - $to_hollow) * $shift}]
    if {$to_output} {
      set time [expr {min($time, $period - $output_max)}]
    }
    set time [expr {round($time)}]
  }
  set boundary($name) $time
  puts $log "$name\t$arrival\t$slack\t$from_hollow\t$to_hollow\t$time"
}
close $log

# one file a unit: its ports by name, or by the names of the nets at a hollow unit's ports
proc write_budgets {unit entries} {
  set channel [open $::env(BUDGET_DIR)/$unit.sdc w]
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
  write_budgets $unit $entries
}
