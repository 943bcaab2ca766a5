# Squall-IFU timing constraints, ASAP7 units (ps)
set clock_period 2500
set input_max 800
set input_min 50
set output_max 800
set output_min 50
set max_fanout 16
set max_transition 320

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Design rules
set_max_fanout $max_fanout [current_design]
set_max_transition $max_transition [current_design]

# Reset is released synchronously outside the block. Before placement its net is one unbuffered
# wire, so its recovery and removal checks are cut in synthesis and in the timing of its netlist,
# which set PRE_LAYOUT_TIMING=1. Layout buffers the reset and times these checks.
if {[info exists ::env(PRE_LAYOUT_TIMING)] && $::env(PRE_LAYOUT_TIMING)} {
  set_false_path -from [get_ports rst_ni]
}
