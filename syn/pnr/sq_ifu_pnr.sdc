# Layout constraints: the common constraints, with the reset and the ports timed on the clock tree
source [file join $::env(DESIGN_DIR) .. sq_ifu.sdc]

# The reset is buffered after placement, so its recovery and removal checks are timed here.
unset_path_exceptions -from [get_ports rst_ni]

# Port clock
# The port delays count from the clock's arrival at one of our own registers, the first valid flop
# of the micro-op queue's head row, at each corner. The registers of our neighbours sit on the same
# core clock tree as ours, so their clock comes as late as ours in the slow corner and as early in
# the fast one. A virtual clock with a fixed latency gave both corners the slow tree's insertion
# delay, which failed output hold in the fast corner and passed input hold there by the difference.
# The flop was chosen because its clock arrives within the band of our flops' arrivals, within 20 ps
# of their median at both corners in two layouts of the large build (band 625 to 661 ps at WC and
# 359 to 383 ps at BC in one, 832 to 894 ps and 476 to 526 ps in the other), and the SRAM macros,
# whose clock pins the tree reaches up to 350 ps earlier, are left out because our neighbours
# launch and sample the port signals in flops.
# Before the tree is built, the reference and the registers all sit at the ideal clock edge.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set port_reference [get_pins -of_objects [get_cells {u_ifu.u_uopq.head_valid_q\[0\]*}] \
  -filter {is_register_clock == 1}]
if {[llength $port_reference] != 1} {
  error "port clock: [llength $port_reference] reference pins instead of one"
}

unset_input_delay -clock [get_clocks clk] [all_inputs]
unset_output_delay -clock [get_clocks clk] [all_outputs]
set_input_delay -max $input_max -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $port_reference [all_outputs]
