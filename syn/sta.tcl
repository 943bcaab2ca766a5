# Setup timing of a synthesized netlist at the slow corner, with ideal clock and wires

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Constraint checks
puts "== check_setup"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks
puts "== end check_setup"

# Worst setup path
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
  -fields {fanout slew cap input_pins} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1

# Hold before the clock tree, for information
report_worst_slack -min -digits 1

# Slew, load and fan-out limits, each check's violators with the timer's own count after them
foreach check {max_slew max_capacitance max_fanout} {
  puts "== $check"
  report_check_types -$check -violators -digits 1
  puts "== end $check"
}
puts "violations max_slew [sta::max_slew_violation_count]"
puts "violations max_capacitance [sta::max_capacitance_violation_count]"
puts "violations max_fanout [sta::max_fanout_violation_count]"

# Worst endpoints
report_checks -path_delay max -group_path_count $::env(STA_PATHS) -endpoint_path_count 1 \
  -format end -digits 1
