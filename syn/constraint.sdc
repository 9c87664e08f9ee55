# Wilberforce-NPU timing constraints

# Define the 80 MHz core clock
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# Budget IO delays as a share of the period
set io_max_delay [expr {0.30 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

# Constrain every port
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

set_input_delay -clock clk -max $io_max_delay $input_ports
set_input_delay -clock clk -min $io_min_delay $input_ports
set_output_delay -clock clk -max $io_max_delay $output_ports
set_output_delay -clock clk -min $io_min_delay $output_ports

# Exclude the asynchronous reset input of the whole NPU or radar chain,
# because it only enters the reset synchronizer, whose two flops remove the
# metastability. A unit's rst_n comes from that synchronizer and is timed
# like any input.
if {[current_design] in {wf_npu_top wf_rdr_top}} {
  set_false_path -from [get_ports rst_n]
}
