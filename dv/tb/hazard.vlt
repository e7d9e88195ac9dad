`verilator_config
// Coverage is reported for the RTL only, so the testbench code carries no line points.
coverage_off -file "*dv/tb/*"
