../../../rtl/sq_pkg.sv
../../../rtl/sq_ras.sv
tb_ras.sv
