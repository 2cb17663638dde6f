`verilator_config
// the testbench, the sample core and the wrappers of the harnesses are not counted
coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
