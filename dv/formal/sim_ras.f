../../rtl/sq_pkg.sv
sq_formal_pkg.sv
../../rtl/sq_ras.sv
sq_formal_ras_dut.sv
sq_formal_ras.sv
tb_formal_ras.sv
