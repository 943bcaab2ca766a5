# Squall-IFU timing constraints, ASAP7 units (ps)
set clock_period 2500
set input_max 800
set input_min 50
set output_max 800
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Reset is released synchronously outside the block and is not buffered before placement.
set_input_delay -max $input_max -clock clk [all_inputs]
set_input_delay -min $input_min -clock clk [all_inputs]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
