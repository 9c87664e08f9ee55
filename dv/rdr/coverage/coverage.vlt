`verilator_config
// Count only the radar design: its testbenches and checkers carry no design coverage
coverage_off -file "*dv/rdr/tb/*"
coverage_off -file "*dv/rdr/unit/*"
coverage_off -file "*dv/rdr/checkers/*_chk.sv"
