`verilator_config

// Only the design is instrumented. The patterns match the benches, the stand-ins, the reference
// model, the SRAM models and the simulator's own std package under every path that the file
// lists give them.
coverage_off -file "*/tb.sv"
coverage_off -file "*/tb_*"
coverage_off -file "*/sq_tb_*"
coverage_off -file "*_standin.sv"
coverage_off -file "*/models/*"
coverage_off -file "*/ref/*"
coverage_off -file "*verilated_std.sv"
