../../rtl/sq_pkg.sv
sq_formal_pkg.sv
../../rtl/sq_icache_mshr.sv
sq_formal_mshr_dut.sv
sq_formal_mshr.sv
tb_formal_mshr.sv
