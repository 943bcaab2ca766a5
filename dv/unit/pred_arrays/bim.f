-F common.f
../../../rtl/sq_bim.sv
tb_bim.sv
