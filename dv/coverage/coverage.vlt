`verilator_config
// testbench code does not count
coverage_off -file "dv/*"
coverage_off -file "build/*"
