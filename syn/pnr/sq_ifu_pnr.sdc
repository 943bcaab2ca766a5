# Layout constraints: the common constraints, with the reset and the ports timed on the clock tree
source [file join $::env(DESIGN_DIR) .. sq_ifu.sdc]

# The reset is buffered after placement, so its recovery and removal checks are timed here.
unset_path_exceptions -from [get_ports rst_ni]

# Port clock
# The registers behind our ports sit on the core's clock tree, as ours do, so the port delays count
# from a virtual clock that carries our insertion delay (311 to 614 ps at WC after clock tree
# synthesis of the small build). Against the ideal clock, every input register missed hold by the
# whole tree latency. Until the tree is built, the block's clock takes the same latency as ideal.
set clock_insertion 500
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

create_clock -name clk_ports -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_ports]
set_clock_latency $clock_insertion [get_clocks clk]

unset_input_delay -clock [get_clocks clk] [all_inputs]
unset_output_delay -clock [get_clocks clk] [all_outputs]
set_input_delay -max $input_max -clock clk_ports $data_inputs
set_input_delay -min $input_min -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]
