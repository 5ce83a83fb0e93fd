`verilator_config
// testbench code does not count, apart from the cover points bound in from here
coverage_off -file "dv/*"
coverage_off -file "build/*"
coverage_on -file "dv/coverage/*"
