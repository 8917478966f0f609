`verilator_config
// Measure the RTL only, not the testbench or the checkers
coverage_off -file "*dv/tb/*"
coverage_off -file "*rtl/sva/*"
