`verilator_config

// testbench code is not counted
coverage_off -file "*dv/tb/*"
