set clock_period 1739
set input_max 350
set input_min 100
set output_max 350
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ports
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n is asynchronous and enters only through the reset synchronizer
set_false_path -from [get_ports rst_n]
