# times in ps, as the standard-cell Liberty sets them

set clock_period 2500
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

create_clock -name clk -period $clock_period [get_ports clk_i]
# Jitter does not part the two edges of a hold check and skew is timed after the clock tree,
# so hold takes less margin than setup.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# the bridge outside the block registers both sides
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]

set_input_delay -clock clk -max 500 [get_ports rst_ni]
set_input_delay -clock clk -min 50 [get_ports rst_ni]

# The assert edge of rst_ni clears the synchronizer without a clock, so it has no timing
# relation to clk. The release stays timed into the synchronizer.
set_false_path -fall_from [get_ports rst_ni]
