# Squall-IFU timing constraints, ASAP7 units (ps, fF)
set clock_period 2500
set input_max 800
set input_min 50
set output_max 800
set output_min 50
set max_fanout 16
set max_transition 320
set setup_uncertainty 50
set hold_uncertainty 20
set port_driving_cell BUFx4_ASAP7_75t_R
set port_load 3.0

create_clock -name clk -period $clock_period [get_ports clk_i]

# Setup takes 30 ps of source jitter and 20 ps for the error of estimated parasitics. Hold takes
# 20 ps for variation between the launch and capture branches of the tree, which is not derated.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Port drive and load
# Each input is driven by a mid-size buffer of a neighbour. Each output drives a neighbour's flop
# input (about 0.5 fF) through some 15 um of wire (about 2.5 fF). The clock port gets no driving
# cell because the clock tree is built from it.
set_driving_cell -lib_cell $port_driving_cell -pin Y $data_inputs
set_load $port_load [all_outputs]

# Design rules
set_max_fanout $max_fanout [current_design]
set_max_transition $max_transition [current_design]

# Reset is released synchronously outside the block. Before placement its net is one unbuffered
# wire, so its recovery and removal checks are cut in synthesis and in the timing of its netlist,
# which set PRE_LAYOUT_TIMING=1. Layout buffers the reset and times these checks.
if {[info exists ::env(PRE_LAYOUT_TIMING)] && $::env(PRE_LAYOUT_TIMING)} {
  set_false_path -from [get_ports rst_ni]
}
