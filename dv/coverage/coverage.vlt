`verilator_config
// Count only the design: the testbenches and checkers carry no design coverage, and their
// counters made the generated code too large to compile in reasonable time
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/checkers/*_chk.sv"
