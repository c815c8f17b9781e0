# =============================================================================
# sn_top.sdc : core clock and port delays
# =============================================================================
set clk_period   10.183
set input_max    4.000
set input_min    0.500
set output_max   4.000
set output_min   0.500

create_clock -name core_clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.250 [get_clocks core_clk]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay  -clock core_clk -max $input_max  $data_inputs
set_input_delay  -clock core_clk -min $input_min  $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# The reset port is released through the reset synchronizer, so only its
# synchronized copy is timed. Before placement the flow also turns off the
# recovery and removal checks (floorplan_pre.tcl), because the reset net is
# buffered only in the layout.
set_false_path -from [get_ports rst_ni]
