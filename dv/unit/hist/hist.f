../../../rtl/sq_pkg.sv
../../../rtl/sq_hist.sv
tb_hist.sv
