set clock_period 2500
set input_max 500
set input_min 40
set output_max 500
set output_min -40

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n is asserted asynchronously and released through the reset synchronizer, so its path
# into the synchronizer needs no timing
set_false_path -from [get_ports rst_n]
