current_design $::env(DESIGN_NAME)

set clock_period 1875
set input_max [expr {$clock_period * 0.25}]
set output_max [expr {$clock_period * 0.25}]
set input_min 20
set output_min 0

create_clock -name core_clock -period $clock_period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# The asynchronous reset is unbuffered until placement, so its recovery
# and removal checks are left to the placed design.
set_false_path -from [get_ports rst_ni]
