`verilator_config
// Black-box declarations of PDK cells have no logic to lint
lint_off -file "*syn/ihp_blackbox.v"
