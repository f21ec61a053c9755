set clock_period 1739
set port_latency 100
set input_max 350
set input_min 20
set output_max 350
set output_min 0
set port_load 10
set port_transition 40

create_clock -name clk -period $clock_period [get_ports clk]

# ports are timed against a virtual copy of clk. Its source latency stands for the clock tree of the
# logic on the far side in synthesis, and a unit layout has it follow the unit's own tree instead, so
# that both sides of a boundary count from the clock at their registers.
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

# a unit layout reads the boundary times of its ports from its budget file, and a port that the file
# does not name keeps the block's own delays
if {[info exists ::env(PORT_BUDGETS)] && [file exists $::env(PORT_BUDGETS)]} {
  source $::env(PORT_BUDGETS)
}
foreach port $inputs {
  set name [string map {\\ {}} [get_name $port]]
  if {[info exists port_budget($name)]} {
    set_input_delay -max $port_budget($name) -clock clk_ports $port
  } else {
    set_input_delay -max $input_max -clock clk_ports $port
  }
}
foreach port [all_outputs] {
  set name [string map {\\ {}} [get_name $port]]
  if {[info exists port_budget($name)]} {
    set_output_delay -max [expr {$clock_period - $port_budget($name)}] -clock clk_ports $port
  } else {
    set_output_delay -max $output_max -clock clk_ports $port
  }
}
set_input_delay -min $input_min -clock clk_ports $inputs
set_output_delay -min $output_min -clock clk_ports [all_outputs]
