# =============================================================================
# sn_top.sdc : core clock and port delays
# =============================================================================
set clk_period   10.183
set input_max    4.000
set input_min    0.500
set output_max   4.000
set output_min   0.500
set reset_max    2.000
set reset_min    0.100

create_clock -name core_clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.250 [get_clocks core_clk]

# Data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -clock core_clk -max $input_max  $data_inputs
set_input_delay  -clock core_clk -min $input_min  $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# Reset port
# The raw reset of sn_top reaches only the reset synchronizer, whose release
# flop is timed as a register, so the port itself is a false path.
# A unit's rst_ni is that flop's output. Its latest arrival is the flop's
# slow clock-to-output at 50 fF (0.49 ns) plus 1.5 ns for the reset buffers
# and wire of the top, and its earliest is the fast clock-to-output at 5 fF
# (0.12 ns) rounded down with no wire, so recovery and removal are checked
# against both ends.
if {[current_design] eq "sn_top"} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -clock core_clk -max $reset_max [get_ports rst_ni]
  set_input_delay -clock core_clk -min $reset_min [get_ports rst_ni]
}
