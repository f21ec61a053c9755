`verilator_config

// the testbench wrappers and the memory models are not part of the measured design
coverage_off -file "*dv/*"
