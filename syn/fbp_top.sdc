# times in ps, as in the ASAP7 libraries
set clock_period 1667
set input_max 400
set input_min 50
set output_max 400
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# reset is asserted asynchronously and released through the reset synchronizer,
# so its port carries no single-cycle path
set_false_path -from [get_ports rst_ni]
