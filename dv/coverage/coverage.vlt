`verilator_config
// The testbench's own classes carry no design coverage and dominate the build time
coverage_off -file "*dv/tb/*"
