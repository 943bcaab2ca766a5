../../../rtl/sq_pkg.sv
../../../rtl/sq_rotate.sv
../../../rtl/sq_uopq.sv
tb_uopq_edge.sv
