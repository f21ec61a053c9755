set clock_period 1739
set port_latency 100
set input_max 350
set input_min 100
set output_max 350
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# ports are timed against a virtual copy of clk whose source latency stands for the clock tree of the
# logic on the far side, because an ideal clock at the ports would meet a propagated tree inside
# 100 ps lies between the trees of the small units at BC (about 50 ps) and of the large ones at WC
# (about 300 ps), so that neither the inputs of the one nor the outputs of the other need hold chains
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $port_latency [get_clocks clk_ports]
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]

# a hold check compares an edge with itself, so jitter drops out of its uncertainty
set_clock_uncertainty -hold 20 [get_clocks {clk clk_ports}]

# every input and output, rst_n included
# rst_n reaches only the reset synchronizer at the top, and comes from a registered reset copy at a unit,
# so it is timed like the other inputs and needs no exception
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_ports $inputs
set_input_delay -min $input_min -clock clk_ports $inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]
