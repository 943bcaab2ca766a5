../../../rtl/sq_pkg.sv
../../../rtl/sq_regs.sv
tb_regs.sv
