set clock_period 1739
set port_latency 100
set input_max 350
set input_min 20
set output_max 350
set output_min 0
set port_load 10
set port_transition 40

create_clock -name clk -period $clock_period [get_ports clk]

# ports are timed against a virtual copy of clk whose source latency stands for the clock tree of the
# logic on the far side
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $port_latency [get_clocks clk_ports]
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]

# a hold check compares an edge with itself, so jitter drops out of its uncertainty
set_clock_uncertainty -hold 20 [get_clocks {clk clk_ports}]

# input_min is the output hold uncertainty, so a receiver assumes exactly the earliest change that its
# driver is held to
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_transition $port_transition $inputs
set_load $port_load [all_outputs]

# A unit layout reads the boundary times of its ports from its budget file, and a port that the file
# does not name keeps the block's own delays. Its ports then count from the clock at one of its own
# registers at each corner, so that both sides of a boundary count from the clock at their registers.
set port_clock [list -clock clk_ports]
if {[info exists ::env(PORT_BUDGETS)] && [file exists $::env(PORT_BUDGETS)]} {
  source $::env(PORT_BUDGETS)
  set port_clock [list -clock clk -reference_pin [get_pins $port_reference]]
}
foreach port $inputs {
  set name [string map {\\ {}} [get_name $port]]
  if {[info exists port_budget($name)]} {
    set_input_delay -max $port_budget($name) {*}$port_clock $port
  } else {
    set_input_delay -max $input_max {*}$port_clock $port
  }
}
foreach port [all_outputs] {
  set name [string map {\\ {}} [get_name $port]]
  if {[info exists port_budget($name)]} {
    set_output_delay -max [expr {$clock_period - $port_budget($name)}] {*}$port_clock $port
  } else {
    set_output_delay -max $output_max {*}$port_clock $port
  }
}
set_input_delay -min $input_min {*}$port_clock $inputs
set_output_delay -min $output_min {*}$port_clock [all_outputs]
